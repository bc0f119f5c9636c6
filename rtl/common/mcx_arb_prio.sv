// Fixed-priority arbiter
module mcx_arb_prio #(
    parameter int unsigned N = 4
) (
    input  logic [N-1:0] req,
    output logic [N-1:0] grant
);

  // Lowest set bit wins
  assign grant = req & (~req + N'(1));

endmodule
