// Descriptor skid register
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

  logic held;
  pkt_desc_t held_desc;

  // Ready comes from a flop, and a descriptor that the read stage cannot take waits here
  assign in.ready  = rst_n && !held;
  assign out_valid = held || in.valid;
  assign out_desc  = held ? held_desc : in.desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else begin
      held <= out_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!held) begin
      held_desc <= in.desc;
    end
  end

endmodule
