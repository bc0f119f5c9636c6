// Classifier and cache event merge

module mcx_event_merge
  import mcx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    mcx_event_if.sink   outbound,
    mcx_event_if.sink   inbound,
    mcx_event_if.sink   cache,
    mcx_event_if.source merged
);

  localparam int unsigned Sources = 3;
  localparam int unsigned SourceWidth = 2;

  logic [Sources-1:0] request;
  logic [Sources-1:0] grant;
  logic [SourceWidth-1:0] pick;
  logic take;

  // Pick a source
  assign request = {cache.valid, inbound.valid, outbound.valid};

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

  always_comb begin
    case (pick)
      SourceWidth'(1): merged.evt = inbound.evt;
      SourceWidth'(2): merged.evt = cache.evt;
      default: merged.evt = outbound.evt;
    endcase
  end

  assign take = merged.valid && merged.ready;
  assign merged.valid = rst_n && |request;
  assign outbound.ready = rst_n && grant[0] && merged.ready;
  assign inbound.ready = rst_n && grant[1] && merged.ready;
  assign cache.ready = rst_n && grant[2] && merged.ready;

endmodule
