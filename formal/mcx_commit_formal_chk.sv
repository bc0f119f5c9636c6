// Commit order proof checker

module mcx_commit_formal_chk
  import mcx_pkg::*;
  import mcx_commit_pkg::*;
#(
    parameter int unsigned TAG_COUNT = TAGS,
    parameter int unsigned CHAIN_COUNT = CHAIN_KEYS,
    parameter int unsigned RETIRE_SOURCES = 3
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            link_valid,
    input tag_t                            link_tag,
    input chain_key_t                      link_key,
    input logic       [     TAG_COUNT-1:0] live,
    input logic       [     TAG_COUNT-1:0] pred_done,
    input logic       [     TAG_COUNT-1:0] lane_done_seen,
    input logic       [RETIRE_SOURCES-1:0] retire_valid,
    input tag_t                            retire_tag        [RETIRE_SOURCES],
    input logic                            commit_stage_valid,
    input tag_t                            commit_stage_tag
);

  // Tickets wrap, which is exact while a chain holds fewer than 2^COUNT_W tags
  localparam int unsigned COUNT_W = $clog2(TAG_COUNT) + 1;
  localparam int unsigned CHAIN_W = CHAIN_COUNT > 1 ? $clog2(CHAIN_COUNT) : 1;

  logic [COUNT_W-1:0] dispatched[CHAIN_COUNT];
  logic [COUNT_W-1:0] retired_count[CHAIN_COUNT];
  logic [COUNT_W-1:0] committed_count[CHAIN_COUNT];
  logic [COUNT_W-1:0] ticket[TAG_COUNT];
  logic [CHAIN_W-1:0] chain_of[TAG_COUNT];
  logic [TAG_COUNT-1:0] done;
  logic [TAG_COUNT-1:0] retire_once;

  // Merge the retire sources of one cycle
  always_comb begin
    retire_once = '0;
    for (int source = 0; source < RETIRE_SOURCES; source++) begin
      if (retire_valid[source]) begin
        retire_once[retire_tag[source]] = 1'b1;
      end
    end
  end

  // Count dispatches and retirements per chain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int key = 0; key < CHAIN_COUNT; key++) begin
        dispatched[key] <= '0;
        retired_count[key] <= '0;
        committed_count[key] <= '0;
      end
      done <= '0;
    end else begin
      if (link_valid) begin
        dispatched[link_key] <= dispatched[link_key] + 1'b1;
        ticket[link_tag] <= dispatched[link_key];
        chain_of[link_tag] <= CHAIN_W'(link_key);
      end
      for (int t = 0; t < TAG_COUNT; t++) begin
        if (retire_once[t]) begin
          retired_count[chain_of[t]] <= retired_count[chain_of[t]] + 1'b1;
        end
      end
      if (commit_stage_valid) begin
        committed_count[chain_of[commit_stage_tag]] <=
            committed_count[chain_of[commit_stage_tag]] + 1'b1;
      end
      done <= (done | retire_once) & ~(TAG_COUNT'(link_valid) << link_tag);
    end
  end

  // Retire in dispatch order, once per dispatch
  for (genvar source = 0; source < RETIRE_SOURCES; source++) begin : g_order
    always_comb begin
      if (rst_n) begin
        a_commit_order :
        assert (!retire_valid[source] ||
                ticket[retire_tag[source]] == retired_count[chain_of[retire_tag[source]]]);
        a_retire_once : assert (!retire_valid[source] || !done[retire_tag[source]]);
        c_retire : cover (retire_valid[source]);
      end
    end
  end

  // Commit in dispatch order
  always_comb begin
    if (rst_n) begin
      a_commit_in_order :
      assert (!commit_stage_valid ||
              ticket[commit_stage_tag] == committed_count[chain_of[commit_stage_tag]]);
      c_commit : cover (commit_stage_valid);
    end
  end

  // Reach a later packet done before its predecessor, three in one chain and a reused tag
  always_comb begin
    if (rst_n) begin
      c_waits_for_predecessor :
      cover (live[1] && lane_done_seen[1] && !pred_done[1] && chain_of[1] == '0);
      c_three_in_chain : cover (COUNT_W'(dispatched[0] - retired_count[0]) == COUNT_W'(3));
      c_tag_reused : cover (link_valid && done[link_tag]);
    end
  end

endmodule

bind mcx_commit mcx_commit_formal_chk #(
    .TAG_COUNT(TAG_COUNT),
    .CHAIN_COUNT(CHAIN_COUNT),
    .RETIRE_SOURCES(mcx_commit_pkg::RETIRE_SOURCES)
) u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .link_valid(link_valid),
    .link_tag(link_tag),
    .link_key(link_key),
    .live(u_tags.live),
    .pred_done(u_tags.pred_done),
    .lane_done_seen(u_tags.lane_done_seen),
    .retire_valid(u_tags.retire_valid),
    .retire_tag(u_tags.retire_tag),
    .commit_stage_valid(u_tags.commit_stage_valid),
    .commit_stage_tag(tag_t'(u_tags.decide_staged_tag))
);
