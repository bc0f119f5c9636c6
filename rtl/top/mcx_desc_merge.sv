// Lookup descriptor merge

module mcx_desc_merge
  import mcx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    mcx_desc_if.sink   outbound,
    mcx_desc_if.sink   inbound,
    mcx_desc_if.source merged
);

  localparam int unsigned Sources = DIRS;

  logic [Sources-1:0] request;
  logic [Sources-1:0] grant;
  logic pick;
  logic slice_ready;
  logic slice_valid;
  pkt_desc_t picked;

  // Pick a direction
  // Each input carries one direction in admission order, so order per tenant and direction holds.
  assign request = {inbound.valid, outbound.valid};

  mcx_arb_rr #(
      .N(Sources)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (request),
      .advance    (slice_ready),
      .grant      (grant),
      .grant_index(pick)
  );

  assign picked = pick ? inbound.desc : outbound.desc;
  assign outbound.ready = rst_n && grant[0] && slice_ready;
  assign inbound.ready = rst_n && grant[1] && slice_ready;

  // Register toward the cache
  mcx_reg_slice #(
      .WIDTH($bits(pkt_desc_t))
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rst_n && |request),
      .in_ready (slice_ready),
      .in_data  (picked),
      .out_valid(slice_valid),
      .out_ready(merged.ready),
      .out_data (merged.desc)
  );

  assign merged.valid = rst_n && slice_valid;

endmodule
