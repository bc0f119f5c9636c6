// Descriptor input register
module mcx_cache_skid
  import mcx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    mcx_desc_if.sink in,

    output logic      out_valid,
    input  logic      out_ready,
    output pkt_desc_t out_desc
);

  logic slice_ready;

  // Register the descriptor at the cache border, so no path from outside runs on into the set
  // hash and the tag RAM address. Ready comes from a flop.
  mcx_reg_slice #(
      .WIDTH($bits(pkt_desc_t))
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rst_n && in.valid),
      .in_ready (slice_ready),
      .in_data  (in.desc),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_desc)
  );

  assign in.ready = rst_n && slice_ready;

endmodule
