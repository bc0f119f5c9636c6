// SPI lookup stage checker
module mcx_spi_chk #(
    parameter int unsigned ENGINE_SLOT_PERIOD = 4,
    parameter int unsigned BUCKETS = 2048
) (
    input logic clk,
    input logic rst_n,
    input logic clearing,
    input logic in_ready,
    input logic out_valid,
    input logic engine_req_valid,
    input logic engine_grant,
    input logic lookup_read,
    input logic s2_valid,
    input logic fifo_in_ready
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic [$clog2(BUCKETS + 1)-1:0] clear_cycles;

  // Clearing walk length
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_cycles <= '0;
    end else if (clearing) begin
      clear_cycles <= clear_cycles + 1'b1;
    end
  end

  a_clear_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |=> clearing)
  else $error("table not clearing after reset");

  a_clear_length :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $fell(
      clearing
  ) |-> 32'(clear_cycles) == BUCKETS)
  else $error("clearing took %0d cycles instead of %0d", clear_cycles, BUCKETS);

  a_no_transfer_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !in_ready && !out_valid)
  else $error("descriptor port active in reset");

  a_no_input_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) clearing |-> !in_ready)
  else $error("descriptor input ready while the tables clear");

  a_no_output_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) clearing |-> !out_valid)
  else $error("descriptor output valid while the tables clear");

  // Table ownership
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      engine_grant |-> engine_req_valid && !clearing)
  else $error("engine granted without a request");

  a_single_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(engine_grant && lookup_read))
  else $error("engine and lookup own the tables in one cycle");

  a_engine_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      engine_req_valid && !clearing |-> ##[0:ENGINE_SLOT_PERIOD-1] engine_grant)
  else $error("engine request not granted within %0d cycles", ENGINE_SLOT_PERIOD);

  // Result never dropped
  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s2_valid |-> fifo_in_ready)
  else $error("lookup result met a full output queue");

endmodule
