// SPI insert engine checker
module mcx_spi_insert_chk
  import mcx_pkg::*;
#(
    parameter int unsigned RESPONSE_BOUND = 1024
) (
    input logic        clk,
    input logic        rst_n,
    input logic        table_ready,
    input logic        req_valid,
    input logic        req_ready,
    input logic        resp_valid,
    input cmd_status_e resp_status,
    input logic        table_req_valid,
    input logic        table_req_write,
    input logic        table_grant,
    input logic        table_resp_valid,
    input logic        expect_table_response
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic busy;
  logic [$clog2(RESPONSE_BOUND + 1)-1:0] busy_cycles;
  logic [$clog2(SPI_MAX_MOVES + 2)-1:0] writes;
  logic accept;

  assign accept = req_valid && req_ready;

  // One command at a time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      busy_cycles <= '0;
      writes <= '0;
    end else begin
      if (accept) begin
        busy <= 1'b1;
        busy_cycles <= '0;
        writes <= '0;
      end else begin
        if (resp_valid) begin
          busy <= 1'b0;
        end
        if (busy && 32'(busy_cycles) < RESPONSE_BOUND) begin
          busy_cycles <= busy_cycles + 1'b1;
        end
        if (table_grant && table_req_write && 32'(writes) < SPI_MAX_MOVES + 1) begin
          writes <= writes + 1'b1;
        end
      end
    end
  end

  a_no_transfer_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !req_ready && !resp_valid)
  else $error("command port active in reset");

  a_no_accept_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !table_ready |-> !req_ready)
  else $error("command accepted while the tables clear");

  a_no_accept_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) busy |-> !req_ready)
  else $error("command accepted while another is open");

  a_response_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) resp_valid |-> busy)
  else $error("response without a command");

  a_response_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(busy_cycles) < RESPONSE_BOUND)
  else $error("command open for %0d cycles", RESPONSE_BOUND);

  a_status_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      resp_valid |->
      resp_status inside {STATUS_OK, STATUS_TABLE_FULL, STATUS_DUP_SPI, STATUS_NO_SA})
  else $error("illegal status %0d", resp_status);

  // Path length, one write per move and one for the new entry
  a_move_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      table_grant && table_req_write |-> 32'(writes) < SPI_MAX_MOVES + 1)
  else $error("more than %0d moves in one insert", SPI_MAX_MOVES);

  a_table_response :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) expect_table_response |-> table_resp_valid)
  else $error("table read data missing");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) table_grant |-> table_req_valid)
  else $error("grant without a table request");

endmodule
