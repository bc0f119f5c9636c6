// Scheduler and dispatch checks
module mcx_sched_chk
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  pop_valid,
    input logic  pop_nonempty,
    input logic  s3_valid,
    input logic  s3_apply,
    input logic  ctx_resp_valid,
    input logic  check_push,
    input logic  check_in_ready,
    input logic  key_in_ready,
    input logic  precheck_push,
    input logic  precheck_in_ready,
    input logic  precheck_issue,
    input logic  result_in_ready,
    input logic  r_valid,
    input logic  r_apply,
    input logic  seq_resp_valid,
    input logic  life_resp_valid,
    input logic  retry_read,
    input logic  retry_room,
    input logic  take_valid,
    input logic  write_valid,
    input logic  h_valid,
    input logic  h_to_lane,
    input logic  h_lane_valid,
    input logic  tag_valid,
    input logic  tag_ready,
    input logic  template_push,
    input logic  template_in_ready,
    input logic  job_push,
    input logic  job_in_ready,
    input logic  lane_fire,
    input page_t template_page,
    input page_t job_page,
    input logic  flush_valid,
    input logic  flush_drained,
    input logic  flush_grant,
    input logic  pick_valid,
    input logic  h_flushed,
    input logic  tag_flushed,
    input logic  tag_to_lane,
    input logic  decide_fire,
    input logic  decide_fragment,
    input logic  decide_to_lane,
    input logic  decide_take,
    input logic  decide_charge
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop_valid |-> pop_nonempty)
  else $error("popped an empty list");

  a_ctx_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ctx_resp_valid == (s3_valid && s3_apply))
  else $error("context response out of step with the dispatch pipeline");

  a_check_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) check_push |-> check_in_ready && key_in_ready)
  else $error("check or key queue overflowed past its credits");

  a_reads_answered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) r_valid && r_apply |-> life_resp_valid)
  else $error("lifetime read not answered in the decision stage");

  a_precheck_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) precheck_push |-> precheck_in_ready)
  else $error("pre-check queue overflowed past its credits");

  // The window read answers exactly three cycles after it is taken, and only then
  a_precheck_answered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) precheck_issue |-> ##3 seq_resp_valid)
  else $error("pre-check not answered three cycles after it was taken");

  a_answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seq_resp_valid |-> $past(
      precheck_issue, 3
  ) && $past(
      rst_n, 3
  ))
  else $error("pre-check answer without a request");

  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) seq_resp_valid |-> result_in_ready)
  else $error("pre-check answer lost");

  a_template_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) template_push |-> template_in_ready)
  else $error("header template queue overflowed past the job backlog");

  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) job_push |-> job_in_ready)
  else $error("job queue overflowed past the job backlog");

  a_template_matches_job :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lane_fire |-> template_page == job_page)
  else $error("header template paired with the job of another packet");

  a_retry_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) retry_read |-> retry_room)
  else $error("retry output overflowed");

  a_take_charges :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take_valid |-> write_valid)
  else $error("sequence number taken without a lifetime charge");

  a_lane_before_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tag_valid && h_to_lane |-> h_lane_valid && h_valid)
  else $error("tag offered before a lane was chosen");

  a_drained_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) flush_drained |-> $past(
      flush_valid
  ))
  else $error("flush drained with no request");

  a_flush_pop_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) flush_grant |-> !pick_valid)
  else $error("flush and DRR popped in one cycle");

  a_flushed_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tag_valid && h_flushed |-> tag_flushed && !tag_to_lane)
  else $error("flushed packet not dropped under FLUSHED");

  a_fragment_unprotected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      decide_fire && decide_fragment |-> !decide_to_lane && !decide_take && !decide_charge)
  else $error("fragment under a transport SA protected or charged");

  c_flush_pop :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) flush_grant ##1 flush_grant);

  c_precheck_held :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) precheck_push ##1 !precheck_issue [* 2]);

  c_fragment_default :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) decide_fire && decide_fragment);

  c_tag_stall :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) tag_valid && !tag_ready);

endmodule
