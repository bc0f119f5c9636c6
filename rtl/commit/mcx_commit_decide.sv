// Commit decision of the picked tag

module mcx_commit_decide
  import mcx_pkg::*;
  import mcx_commit_pkg::*;
(
    // Picked tag and its records
    input logic         decide_valid,
    input tag_t         decide_tag,
    input commit_info_t commit_data,
    input lane_result_t result_data,

    // Finish queue and replay check
    input  logic                    finish_ready,
    output finish_entry_t           decision,
    output logic                    decide_done,
           mcx_seq_commit_if.client seq
);

  logic inbound_lane;
  logic icv_fail;
  logic pad_fail;

  // Decide: dispatch drop, then ICV, then padding, then the replay answer at finish

  assign inbound_lane = commit_data.packet.dir == DIR_IN && commit_data.to_lane;
  assign icv_fail = inbound_lane && !result_data.icv_ok;
  assign pad_fail = inbound_lane && !result_data.pad_ok;

  always_comb begin
    decision.tag = decide_tag;
    decision.packet = commit_data.packet;
    if (inbound_lane) begin
      decision.packet.out_length = result_data.out_length;
    end
    decision.slot = commit_data.slot;
    decision.pinned = commit_data.pinned;
    decision.version = commit_data.version;
    decision.replay_check = 1'b0;
    decision.drop_reason = DROP_NONE;
    if (commit_data.drop_reason != DROP_NONE) begin
      decision.kind = FINISH_DROP;
      decision.drop_reason = commit_data.drop_reason;
    end else if (commit_data.dest == DEST_NET) begin
      decision.kind = FINISH_NET;
    end else if (icv_fail) begin
      decision.kind = FINISH_DROP;
      decision.drop_reason = DROP_ICV;
    end else if (pad_fail) begin
      decision.kind = FINISH_DROP;
      decision.drop_reason = DROP_PADDING;
    end else begin
      decision.kind = FINISH_HOST;
      decision.replay_check = inbound_lane;
    end
  end

  // Ask for the replay check and window update together with the push, so answers stay in order
  assign decide_done = decide_valid && finish_ready && (!decision.replay_check || seq.req_ready);

  assign seq.req_valid = decide_valid && decision.replay_check && finish_ready;
  assign seq.req_slot = commit_data.slot;
  assign seq.req_seq = commit_data.seq;
  assign seq.req_window = commit_data.window;
  assign seq.req_update = 1'b1;

endmodule
