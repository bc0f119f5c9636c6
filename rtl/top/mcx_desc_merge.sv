// Lookup descriptor merge

module mcx_desc_merge
  import mcx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Admission stop of a tenant being flushed
    input logic    flush_valid,
    input tenant_t flush_tenant,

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
  pkt_desc_t marked;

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

  // Drop a flushed tenant's packets here so none of them reaches a queue after the flush starts
  always_comb begin
    marked = picked;
    if (flush_valid && picked.pkt.tenant == flush_tenant && picked.action != ACTION_DROP) begin
      marked.action = ACTION_DROP;
      marked.drop_reason = DROP_FLUSHED;
    end
  end
  assign outbound.ready = rst_n && grant[0] && slice_ready;
  assign inbound.ready  = rst_n && grant[1] && slice_ready;

  // Register toward the cache
  mcx_reg_slice #(
      .WIDTH($bits(pkt_desc_t))
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rst_n && |request),
      .in_ready (slice_ready),
      .in_data  (marked),
      .out_valid(slice_valid),
      .out_ready(merged.ready),
      .out_data (merged.desc)
  );

  assign merged.valid = rst_n && slice_valid;

endmodule
