// Sequencing unit checker

module mcx_seq_chk
  import mcx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic check_accept,
    input logic check_answer,
    input logic commit_accept,
    input logic commit_answer,
    input logic lease_push,
    input logic lease_queue_ready,
    input logic lease_done,
    input logic lease_sent_valid,
    input logic mem_req_valid,
    input logic mem_req_ready,
    input logic [AXI_ADDR_W-1:0] mem_req_addr,
    input logic wb_answer,
    input logic wb_slot_pending,
    input logic window_write,
    input logic window_read_granted,
    input logic check_waiting,
    input logic lease_error,
    input logic expire_valid,
    input logic expire_restore,
    input logic report_push,
    input logic report_room
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  int unsigned commits_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commits_open <= 0;
    end else begin
      commits_open <= commits_open + 32'(commit_accept) - 32'(commit_answer);
    end
  end

  // Pre-check answers three cycles after acceptance
  a_check_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) check_accept |-> ##3 check_answer)
  else $error("pre-check not answered three cycles after acceptance");

  a_check_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) check_answer |-> $past(
      check_accept, 3
  ))
  else $error("pre-check answer without a request");

  // Commit answers follow requests
  a_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) commit_answer |-> commits_open != 0)
  else $error("commit answer without an open request");

  // Lease queue and responses
  a_lease_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lease_push |-> lease_queue_ready)
  else $error("lease push into a full queue");

  a_lease_response :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lease_done |-> lease_sent_valid)
  else $error("lease write response with no write sent");

  a_lease_addr_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && mem_req_valid && !mem_req_ready |=>
      mem_req_valid && $stable(
      mem_req_addr
  ))
  else $error("lease address changed while waiting");

  // A write-back never reads a number whose lease is unanswered
  a_wb_after_lease :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wb_answer |-> !wb_slot_pending)
  else $error("write-back answered while the slot's lease write is open");

  // The window port serves one access a cycle
  a_window_port :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(window_write && window_read_granted))
  else $error("window array written and read in one cycle");

  // An aged pre-check waits only for the commit writes already in flight
  a_check_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) not (check_waiting [* mcx_seq_pkg::PRECHECK_AGE + 4]))
  else $error("pre-check waited past its bound");

  // Every error response expires its slot once and keeps a place for its event. A fill of a
  // record expired on a lease error raises the expiry again, once no error response needs the port.
  a_error_expires :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) expire_valid == ($past(
      lease_error
  ) || expire_restore))
  else $error("expiry out of step with the lease error responses");

  a_report_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) report_push |-> report_room)
  else $error("lease error report lost on a full queue");

endmodule
