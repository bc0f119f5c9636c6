// Commit checker

module mcx_commit_chk
  import mcx_pkg::*;
  import mcx_commit_pkg::*;
#(
    parameter int unsigned RETIRE_SOURCES = 3
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              dispatch_valid,
    input logic                              dispatch_ready,
    input logic         [  $bits(tag_t)-1:0] dispatch_tag,
    input drop_reason_e                      dispatch_drop_reason,
    input dest_e                             dispatch_dest,
    input logic                              dispatch_to_lane,
    input logic                              net_valid,
    input logic                              net_ready,
    input logic                              net_fully_written,
    input tag_t                              net_tag,
    input page_t                             net_head,
    input logic                              host_valid,
    input logic                              host_ready,
    input tag_t                              host_tag,
    input page_t                             host_head,
    input logic                              seq_valid,
    input logic                              seq_ready,
    input slot_t                             seq_slot,
    input seq_t                              seq_seq,
    input logic                              free_valid,
    input logic                              free_ready,
    input page_t                             free_head,
    input logic         [          TAGS-1:0] live,
    input logic         [          TAGS-1:0] pred_done,
    input logic         [          TAGS-1:0] retired,
    input logic         [          TAGS-1:0] lane_done_seen,
    input logic         [           TAG_W:0] pool_count,
    input logic                              link_valid,
    input tag_t                              link_tag,
    input chain_key_t                        link_key,
    input logic                              result_valid,
    input tag_t                              result_tag,
    input logic                              decide_done,
    input tag_t                              decide_tag,
    input logic         [RETIRE_SOURCES-1:0] retire_valid,
    input tag_t                              retire_tag          [RETIRE_SOURCES],
    input logic                              commit_stage_valid,
    input tag_t                              commit_stage_tag
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Handshakes
  mcx_valid_ready_chk #(
      .WIDTH($bits(drop_reason_e) + $bits(dest_e) + 1)
  ) u_dispatch (
      .clk(clk),
      .rst_n(rst_n),
      .valid(dispatch_valid),
      .ready(dispatch_ready),
      .payload({dispatch_drop_reason, dispatch_dest, dispatch_to_lane})
  );

  mcx_valid_ready_chk #(
      .WIDTH($bits(tag_t) + $bits(page_t))
  ) u_net (
      .clk(clk),
      .rst_n(rst_n),
      .valid(net_valid),
      .ready(net_ready),
      .payload({net_tag, net_head})
  );

  mcx_valid_ready_chk #(
      .WIDTH($bits(tag_t) + $bits(page_t))
  ) u_host (
      .clk(clk),
      .rst_n(rst_n),
      .valid(host_valid),
      .ready(host_ready),
      .payload({host_tag, host_head})
  );

  mcx_valid_ready_chk #(
      .WIDTH($bits(slot_t) + $bits(seq_t))
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .valid(seq_valid),
      .ready(seq_ready),
      .payload({seq_slot, seq_seq})
  );

  mcx_valid_ready_chk #(
      .WIDTH($bits(page_t))
  ) u_free (
      .clk(clk),
      .rst_n(rst_n),
      .valid(free_valid),
      .ready(free_ready),
      .payload(free_head)
  );

  a_written_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      net_valid && !net_ready && net_fully_written |=> net_fully_written)
  else $error("fully_written fell while the release waited");

  a_no_accept_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> !dispatch_ready)
  else $error("dispatch accepted while in reset");

  // Dispatch records
  a_drop_stays :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dispatch_valid && dispatch_drop_reason != DROP_NONE |-> !dispatch_to_lane &&
      dispatch_dest == DEST_NONE)
  else $error("dispatch drop sent to a lane or an egress");

  a_kept_has_dest :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dispatch_valid && dispatch_drop_reason == DROP_NONE |-> dispatch_dest != DEST_NONE)
  else $error("packet kept with no destination");

  // Tag life
  a_tags_conserved :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(pool_count) + $countones(
      live
  ) + int'(link_valid) == TAGS)
  else $error("tags lost or duplicated: pool %0d live %0d", pool_count, $countones(live));

  a_take_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      dispatch_valid && dispatch_ready |-> !live[dispatch_tag])
  else $error("tag %0d handed out while live", dispatch_tag);

  a_result_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      result_valid |-> live[result_tag] && !lane_done_seen[result_tag])
  else $error("lane result for tag %0d not waiting on a lane", result_tag);

  a_free_after_retire :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      decide_done |-> live[decide_tag] && (retired[decide_tag] || retire_valid[1]))
  else $error("tag %0d freed before it retired", decide_tag);

  for (genvar source = 0; source < RETIRE_SOURCES; source++) begin : g_retire
    a_retire_in_turn :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        retire_valid[source] |-> live[retire_tag[source]] && pred_done[retire_tag[source]])
    else $error("tag %0d retired before its predecessor", retire_tag[source]);
  end

  // Chain order model: every chain counts its dispatches and its retirements, and a tag must
  // retire with exactly the count it was dispatched with.
  int unsigned dispatched[CHAIN_KEYS];
  int unsigned retired_count[CHAIN_KEYS];
  int unsigned committed_count[CHAIN_KEYS];
  int unsigned ticket[TAGS];
  chain_key_t chain_of[TAGS];
  logic [TAGS-1:0] retire_once;

  always_comb begin
    retire_once = '0;
    for (int source = 0; source < RETIRE_SOURCES; source++) begin
      if (retire_valid[source]) begin
        retire_once[retire_tag[source]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int key = 0; key < CHAIN_KEYS; key++) begin
        dispatched[key] <= 0;
        retired_count[key] <= 0;
        committed_count[key] <= 0;
      end
    end else begin
      if (link_valid) begin
        dispatched[link_key] <= dispatched[link_key] + 1;
        ticket[link_tag] <= dispatched[link_key];
        chain_of[link_tag] <= link_key;
      end
      for (int t = 0; t < TAGS; t++) begin
        if (retire_once[t]) begin
          retired_count[chain_of[t]] <= retired_count[chain_of[t]] + 1;
        end
      end
      if (commit_stage_valid) begin
        committed_count[chain_of[commit_stage_tag]] <=
            committed_count[chain_of[commit_stage_tag]] + 1;
      end
    end
  end

  // Tags retired since their dispatch
  logic [TAGS-1:0] retired_model;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retired_model <= '0;
    end else begin
      retired_model <= (retired_model | retire_once) & ~(TAGS'(link_valid) << link_tag);
    end
  end

  // One expression per source, so the same property serves the formal proof
  for (genvar source = 0; source < RETIRE_SOURCES; source++) begin : g_order
    a_commit_order :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !retire_valid[source] ||
        ticket[retire_tag[source]] == retired_count[chain_of[retire_tag[source]]])
    else $error("tag %0d retired out of chain order", retire_tag[source]);

    a_retire_once :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !retire_valid[source] || !retired_model[retire_tag[source]])
    else $error("tag %0d retired twice", retire_tag[source]);
  end

  // Commits take the same tickets in their own count
  a_commit_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !commit_stage_valid ||
      ticket[commit_stage_tag] == committed_count[chain_of[commit_stage_tag]])
  else $error("tag %0d committed out of chain order", commit_stage_tag);

endmodule

bind mcx_commit mcx_commit_chk #(
    .RETIRE_SOURCES(mcx_commit_pkg::RETIRE_SOURCES)
) u_commit_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dispatch_valid(dispatch.valid),
    .dispatch_ready(dispatch.ready),
    .dispatch_tag(dispatch.free_tag),
    .dispatch_drop_reason(dispatch.drop_reason),
    .dispatch_dest(dispatch.dest),
    .dispatch_to_lane(dispatch.to_lane),
    .net_valid(net_release.valid),
    .net_ready(net_release.ready),
    .net_fully_written(net_release.fully_written),
    .net_tag(net_release.tag),
    .net_head(net_release.head),
    .host_valid(host_release.valid),
    .host_ready(host_release.ready),
    .host_tag(host_release.tag),
    .host_head(host_release.head),
    .seq_valid(seq.req_valid),
    .seq_ready(seq.req_ready),
    .seq_slot(seq.req_slot),
    .seq_seq(seq.req_seq),
    .free_valid(drop_free.valid),
    .free_ready(drop_free.ready),
    .free_head(drop_free.head),
    .live(u_tags.live),
    .pred_done(u_tags.pred_done),
    .retired(u_tags.retired),
    .lane_done_seen(u_tags.lane_done_seen),
    .pool_count(pool_count),
    .link_valid(link_valid),
    .link_tag(link_tag),
    .link_key(link_key),
    .result_valid(result_valid),
    .result_tag(result.tag),
    .decide_done(decide_done),
    .decide_tag(decide_tag),
    .retire_valid(u_tags.retire_valid),
    .retire_tag(u_tags.retire_tag),
    .commit_stage_valid(u_tags.commit_stage_valid),
    .commit_stage_tag(tag_t'(u_tags.decide_staged_tag))
);
