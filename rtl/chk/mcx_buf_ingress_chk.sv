// Ingress writer checker

module mcx_buf_ingress_chk
  import mcx_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    tready,
    input logic    cell_room,
    input logic    request_room,
    input logic    close_open,
    input logic    alloc_req,
    input logic    alloc_grant,
    input logic    alloc_deny,
    input tenant_t alloc_tenant,
    input dir_e    alloc_dir
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // The writer holds the stream only while its own buffering is full. Reset is sampled in the
  // antecedent too, because disable iff sees the new value at the edge that ends reset.
  a_tready_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rst_n && !tready |-> !cell_room || !request_room || close_open)
  else $error("tready low with room in the writer");

  a_alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      alloc_req && !alloc_grant && !alloc_deny |=> alloc_req
      && $stable(
      alloc_tenant
  ) && $stable(
      alloc_dir
  ))
  else $error("page request withdrawn before an answer");

  a_alloc_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (alloc_grant || alloc_deny) |-> alloc_req && !(alloc_grant && alloc_deny))
  else $error("page answer without a request");

endmodule
