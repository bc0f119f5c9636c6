// DRR checks
module mcx_drr_chk
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
#(
    parameter int unsigned PROGRESS_BOUND = 16500
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      allow,
    input logic     [      DIRS-1:0] serve,
    input logic     [      DIRS-1:0] grant,
    input logic     [      DIRS-1:0] open,
    input logic     [    QUEUES-1:0] queue_nonempty,
    input logic     [    QUEUES-1:0] conforming,
    input logic                      pick_valid,
    input queue_t                    pick_queue,
    input logic     [INFLIGHT_W-1:0] inflight_out,
    input logic     [INFLIGHT_W-1:0] inflight_in,
    input logic                      return_valid,
    input dir_e                      return_dir,
    input pkt_len_t                  return_length,
    input pkt_len_t                  pick_length,
    input pkt_len_t                  charge_out,
    input pkt_len_t                  charge_in,
    input logic                      growth_valid,
    input logic     [  GROWTH_W-1:0] growth_bytes,
    input logic     [    OWED_W-1:0] owed_growth_queue
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam int unsigned WaitWidth = $clog2(PROGRESS_BOUND + 2);

  logic [WaitWidth-1:0] waited[QUEUES];

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      grant
  ) && (grant & ~serve) == '0)
  else $error("DRR granted a direction that did not ask");

  a_grant_allowed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) grant != '0 |-> allow)
  else $error("DRR picked while dispatch had no room");

  a_pick_backlogged :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pick_valid |-> queue_nonempty[pick_queue] && conforming[pick_queue])
  else $error("DRR picked an empty or non-conforming queue");

  a_pick_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pick_valid |-> open[pick_queue[0]])
  else $error("DRR picked from a closed direction");

  a_return_covered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      return_valid |-> INFLIGHT_W'(return_length) <=
          (return_dir == DIR_OUT ? inflight_out : inflight_in))
  else $error("more bytes returned than were in flight");

  a_charge_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pick_valid |-> (grant[DIR_OUT] ? charge_out : charge_in) >= pick_length)
  else $error("DRR charge wrapped past the frame length");

  a_owed_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      growth_valid |-> (OWED_W + 1)'(owed_growth_queue) + (OWED_W + 1)'(growth_bytes) <
          (OWED_W + 1)'({OWED_W{1'b1}}))
  else $error("owed ESP growth reached its limit");

  // Count the cycles a backlogged, conforming queue of an open direction waits while dispatch
  // has room. The bound holds while every weight times DRR_QUANTUM is at most 8,192 bytes and
  // frames are at least 64 bytes long.
  always_ff @(posedge clk) begin
    for (int q = 0; q < QUEUES; q++) begin
      if (!rst_n || !queue_nonempty[q] || !conforming[q] ||
          (pick_valid && pick_queue == queue_t'(q))) begin
        waited[q] <= '0;
      end else if (open[q%2] && allow && waited[q] <= WaitWidth'(PROGRESS_BOUND)) begin
        waited[q] <= waited[q] + 1'b1;
      end
    end
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_progress
    a_progress :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) waited[q] <= WaitWidth'(PROGRESS_BOUND))
    else $error("queue %0d waited past the DRR progress bound", q);
  end

  // Count only the slots offered to the queue's direction, as the formal proof does. This count
  // never passes waited, so the same bound applies.
  logic [WaitWidth-1:0] offered[QUEUES];

  always_ff @(posedge clk) begin
    for (int q = 0; q < QUEUES; q++) begin
      if (!rst_n || !queue_nonempty[q] || !conforming[q] ||
          (pick_valid && pick_queue == queue_t'(q))) begin
        offered[q] <= '0;
      end else if (open[q%2] && allow && !grant[1-q%2] && offered[q] <= WaitWidth'(PROGRESS_BOUND)) begin
        offered[q] <= offered[q] + 1'b1;
      end
    end
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_offered
    a_progress_offered :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) offered[q] <= WaitWidth'(PROGRESS_BOUND))
    else $error("queue %0d waited past the DRR progress bound in offered slots", q);
  end

endmodule
