// Buffer port handshake checker

module mcx_buf_writers_chk
  import mcx_pkg::*;
#(
    parameter int unsigned WRITERS = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic  [     WRITERS-1:0] wr_valid,
    input logic  [     WRITERS-1:0] wr_ready,
    input page_t                    wr_page     [     WRITERS],
    input logic  [     WRITERS-1:0] wr_cell,
    input logic                     splice_valid,
    input logic                     splice_ready,
    input logic  [XBAR_OUTPUTS-1:0] walk_req,
    input logic  [XBAR_OUTPUTS-1:0] walk_grant,
    input page_t                    walk_page   [XBAR_OUTPUTS]
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Cell writers hold their request until taken
  for (genvar w = 0; w < WRITERS; w++) begin : g_writer
    page_t page;
    page_t page_q;
    logic  cell_q;

    assign page = wr_page[w];

    // Keep past values in registers, because Verilator 5.052 reads $stable of a signal declared in
    // a generate loop from the first iteration
    always_ff @(posedge clk) begin
      page_q <= page;
      cell_q <= wr_cell[w];
    end

    a_write_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        wr_valid[w] && !wr_ready[w] |=> wr_valid[w] && page == page_q && wr_cell[w] == cell_q)
    else $error("cell writer %0d withdrew its write", w);

    a_ready_only_valid :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wr_ready[w] |-> wr_valid[w])
    else $error("cell writer %0d granted without a request", w);
  end

  for (genvar o = 0; o < XBAR_OUTPUTS; o++) begin : g_walker
    page_t page;
    page_t page_q;

    assign page = walk_page[o];

    always_ff @(posedge clk) page_q <= page;

    a_walk_held :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        walk_req[o] && !walk_grant[o] |=> walk_req[o] && page == page_q)
    else $error("walker %0d withdrew its link read", o);
  end

  a_walk_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(walk_grant))
  else $error("two link reads in one cycle");

  a_splice_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) splice_ready |-> splice_valid)
  else $error("splice slot granted without a release");

endmodule
