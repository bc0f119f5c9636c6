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

  // Cell writers hold their request until taken
  for (genvar w = 0; w < WRITERS; w++) begin : g_writer
    page_t page;

    assign page = wr_page[w];

    a_write_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[w] && !wr_ready[w] |=> wr_valid[w] && $stable(
        page
    ) && $stable(
        wr_cell[w]
    ))
    else $error("cell writer %0d withdrew its write", w);

    a_ready_only_valid :
    assert property (@(posedge clk) disable iff (!rst_n) wr_ready[w] |-> wr_valid[w])
    else $error("cell writer %0d granted without a request", w);
  end

  for (genvar o = 0; o < XBAR_OUTPUTS; o++) begin : g_walker
    page_t page;

    assign page = walk_page[o];

    a_walk_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        walk_req[o] && !walk_grant[o] |=> walk_req[o] && $stable(
        page
    ))
    else $error("walker %0d withdrew its link read", o);
  end

  a_walk_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(walk_grant))
  else $error("two link reads in one cycle");

  a_splice_ready :
  assert property (@(posedge clk) disable iff (!rst_n) splice_ready |-> splice_valid)
  else $error("splice slot granted without a release");

endmodule
