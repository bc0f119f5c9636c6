// Classifier event merge

module mcx_event_merge
  import mcx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    mcx_event_if.sink   outbound,
    mcx_event_if.sink   inbound,
    mcx_event_if.source merged
);

  localparam int unsigned Sources = DIRS;

  logic [Sources-1:0] request;
  logic [Sources-1:0] grant;
  logic pick;
  logic take;

  // Pick a direction
  assign request = {inbound.valid, outbound.valid};

  mcx_arb_rr #(
      .N(Sources)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (request),
      .advance    (take),
      .grant      (grant),
      .grant_index(pick)
  );

  assign take = merged.valid && merged.ready;
  assign merged.valid = rst_n && |request;
  assign merged.evt = pick ? inbound.evt : outbound.evt;
  assign outbound.ready = rst_n && grant[0] && merged.ready;
  assign inbound.ready = rst_n && grant[1] && merged.ready;

endmodule
