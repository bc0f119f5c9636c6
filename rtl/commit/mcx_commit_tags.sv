// Tag state, chain links and retires of commit

module mcx_commit_tags
  import mcx_pkg::*;
  import mcx_commit_pkg::*;
#(
    parameter  int unsigned TAG_COUNT = TAGS,
    localparam int unsigned TagWidth  = $clog2(TAG_COUNT)
) (
    input logic clk,
    input logic rst_n,

    // Dispatched packet, linked behind the tail of its chain
    input  logic                      link_valid,
    input  logic       [TagWidth-1:0] link_tag,
    input  chain_key_t                link_key,
    input  logic                      link_to_lane,
    input  logic                      link_dest_net,
    input  logic                      link_cut_through,
    output tag_gen_t                  link_gen,
    input  logic                      tail_known,
    input  logic       [TagWidth-1:0] tail_tag,
    input  tag_gen_t                  tail_gen,

    // Lane results and first cells
    input logic                                result_valid,
    input logic [TagWidth-1:0]                 result_tag,
    input logic [   LANES-1:0]                 progress_valid,
    input logic [   LANES-1:0][  TagWidth-1:0] progress_tag,
    input logic [   LANES-1:0][PAGE_COUNT_W:0] progress_cells,

    // Releases, egress starts and commit decisions
    input  logic                    release_staged,
    input  logic     [TagWidth-1:0] release_staged_tag,
    input  logic                    release_valid,
    input  logic                    release_taken,
    input  logic     [TagWidth-1:0] release_tag,
    output logic                    release_fully_written,
    input  logic                    started,
    input  logic     [TagWidth-1:0] started_tag,
    input  tag_gen_t                started_gen,
    input  logic                    decide_staged,
    input  logic     [TagWidth-1:0] decide_staged_tag,
    input  logic                    decide_done,
    input  logic     [TagWidth-1:0] decide_tag,

    // Candidates for release and commit
    output logic [TAG_COUNT-1:0] release_ready,
    output logic [TAG_COUNT-1:0] commit_ready
);

  // Tag state
  logic [TAG_COUNT-1:0] live;
  logic [TAG_COUNT-1:0] pred_done;
  logic [TAG_COUNT-1:0] pred_committed;
  logic [TAG_COUNT-1:0] commit_staged;
  logic [TAG_COUNT-1:0] has_succ;
  logic [TAG_COUNT-1:0] retired;
  logic [TAG_COUNT-1:0] lane_done_seen;
  logic [TAG_COUNT-1:0] written_first;
  logic [TAG_COUNT-1:0] released;
  logic [TAG_COUNT-1:0] dest_net;
  logic [TAG_COUNT-1:0] cut_through;
  logic [TagWidth-1:0] succ[TAG_COUNT];
  tag_gen_t gen[TAG_COUNT];
  chain_key_t key[TAG_COUNT];

  // Retire events: a tag becomes done for its successor
  logic [RETIRE_SOURCES-1:0] retire_valid;
  logic [TagWidth-1:0] retire_index[RETIRE_SOURCES];
  // Retired tags at the full tag width, read only by the bound checkers
  // verilator lint_off UNUSEDSIGNAL
  tag_t retire_tag[RETIRE_SOURCES];
  // verilator lint_on UNUSEDSIGNAL
  logic [TAG_COUNT-1:0] retire_set;
  logic [TAG_COUNT-1:0] succ_done_set;
  logic [TAG_COUNT-1:0] written_set;
  logic commit_stage_valid;
  logic [TAG_COUNT-1:0] commit_stage_set;
  logic [TAG_COUNT-1:0] succ_committed_set;
  logic tail_retired;
  logic tail_committed;
  logic tail_open;
  logic link_made;
  logic release_handshake;
  logic started_open;

  // Link behind the tail while it still owes its successor a retire or a commit. The chain key
  // check keeps a stale tail whose generation has wrapped from linking across chains. An event of
  // the tail in the link cycle is taken over at once, because the tail has no successor yet.
  assign link_gen = gen[link_tag] + 1'b1;
  assign tail_retired = retired[tail_tag] || retire_set[tail_tag];
  assign tail_committed = commit_staged[tail_tag] || commit_stage_set[tail_tag];
  assign tail_open = tail_known && live[tail_tag] && gen[tail_tag] == tail_gen &&
      key[tail_tag] == link_key && !(tail_retired && tail_committed);
  assign link_made = link_valid && tail_open;

  // Note a first output cell
  always_comb begin
    written_set = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (progress_valid[lane] && progress_cells[lane] != '0) begin
        written_set[progress_tag[lane]] = 1'b1;
      end
    end
  end

  assign release_handshake = release_valid && release_taken;

  // A first cell reported this cycle counts at once, so a cut-through release skips the flag
  assign release_ready = live & dest_net & pred_done & ~released & (written_first | written_set) &
      (cut_through | lane_done_seen);
  assign release_fully_written = lane_done_seen[release_tag];

  // Commits follow chain order, and a network packet commits only once released and written
  assign commit_ready = live & lane_done_seen & pred_committed & (~dest_net | released);

  // A tag staged for its commit decision counts as committed for its successor, because the
  // commit pick decides tags in the order it stages them
  assign commit_stage_valid = decide_staged && !commit_staged[decide_staged_tag];

  always_comb begin
    commit_stage_set   = '0;
    succ_committed_set = '0;
    if (commit_stage_valid) begin
      commit_stage_set[decide_staged_tag] = 1'b1;
      if (has_succ[decide_staged_tag]) begin
        succ_committed_set[succ[decide_staged_tag]] = 1'b1;
      end
    end
  end

  // A network packet retires when its release is staged or taken fully written, when its egress
  // starts it, or at its commit, whichever comes first; every other packet retires at its commit
  // decision.
  assign started_open = started && live[started_tag] && gen[started_tag] == started_gen &&
      released[started_tag] && !retired[started_tag];

  // Retire a fully written packet once its release is staged, because the pick hands releases to
  // egress in the order it stages them. The successor then follows two cycles behind.
  assign retire_valid[RETIRE_STAGED] = release_staged && lane_done_seen[release_staged_tag] &&
      !retired[release_staged_tag];
  assign retire_index[RETIRE_STAGED] = release_staged_tag;

  assign retire_valid[RETIRE_RELEASE] = release_handshake && lane_done_seen[release_tag] &&
      !retired[release_tag];
  assign retire_index[RETIRE_RELEASE] = release_tag;
  assign retire_valid[RETIRE_COMMIT] = decide_done && !retired[decide_tag];
  assign retire_index[RETIRE_COMMIT] = decide_tag;
  assign retire_valid[RETIRE_STARTED] = started_open;
  assign retire_index[RETIRE_STARTED] = started_tag;

  always_comb begin
    retire_set = '0;
    succ_done_set = '0;
    for (int source = 0; source < RETIRE_SOURCES; source++) begin
      if (retire_valid[source]) begin
        retire_set[retire_index[source]] = 1'b1;
        if (has_succ[retire_index[source]]) begin
          succ_done_set[succ[retire_index[source]]] = 1'b1;
        end
      end
    end
  end

  for (genvar source = 0; source < RETIRE_SOURCES; source++) begin : g_retire_tag
    assign retire_tag[source] = tag_t'(retire_index[source]);
  end

  logic [TAG_COUNT-1:0] link_onehot;
  logic [TAG_COUNT-1:0] tail_onehot;
  logic [TAG_COUNT-1:0] result_onehot;
  logic [TAG_COUNT-1:0] released_onehot;
  logic [TAG_COUNT-1:0] free_onehot;

  always_comb begin
    link_onehot = '0;
    tail_onehot = '0;
    result_onehot = '0;
    released_onehot = '0;
    free_onehot = '0;
    link_onehot[link_tag] = link_valid;
    tail_onehot[tail_tag] = link_made;
    result_onehot[result_tag] = result_valid;
    released_onehot[release_tag] = release_handshake;
    free_onehot[decide_tag] = decide_done;
  end

  // Tag flags; a new tag starts clean, and later events on it are applied over that
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      pred_done <= '0;
      pred_committed <= '0;
      commit_staged <= '0;
      has_succ <= '0;
      retired <= '0;
      lane_done_seen <= '0;
      written_first <= '0;
      released <= '0;
      dest_net <= '0;
      cut_through <= '0;
    end else begin
      live <= (live & ~free_onehot) | link_onehot;
      pred_done <= (pred_done & ~link_onehot) |
          (link_onehot & {TAG_COUNT{!link_made || tail_retired}}) | succ_done_set;
      pred_committed <= (pred_committed & ~link_onehot) |
          (link_onehot & {TAG_COUNT{!link_made || tail_committed}}) | succ_committed_set;
      commit_staged <= (commit_staged & ~link_onehot) | commit_stage_set;
      has_succ <= (has_succ & ~link_onehot) | tail_onehot;
      retired <= (retired & ~link_onehot) | retire_set;
      lane_done_seen <= (lane_done_seen & ~link_onehot) | (link_onehot & {TAG_COUNT{!link_to_lane}}) |
          result_onehot;
      written_first <= (written_first & ~link_onehot) | (link_onehot & {TAG_COUNT{!link_to_lane}}) |
          written_set | result_onehot;
      released <= (released & ~link_onehot) | released_onehot;
      dest_net <= (dest_net & ~link_onehot) | (link_onehot & {TAG_COUNT{link_dest_net}});
      cut_through <= (cut_through & ~link_onehot) | (link_onehot & {TAG_COUNT{link_cut_through}});
    end
  end

  // Generations and chain keys are written only at dispatch; a generation need not start at zero
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TAG_COUNT; t++) begin
        gen[t] <= '0;
      end
    end else if (link_valid) begin
      gen[link_tag] <= link_gen;
    end
  end

  always_ff @(posedge clk) begin
    if (link_valid) begin
      key[link_tag] <= link_key;
    end
    if (link_made) begin
      succ[tail_tag] <= link_tag;
    end
  end

endmodule
