// Limbs times five

module mcx_poly_times5
  import mcx_poly_pkg::*;
(
    // Limb 0 never meets a wrapped column, so it is left out
    // verilator lint_off UNUSEDSIGNAL
    input  poly_reduced_t value,
    // verilator lint_on UNUSEDSIGNAL
    output poly_times5_t  times5
);

  for (genvar k = 1; k < POLY_LIMBS; k++) begin : g_limb
    mcx_poly_add #(
        .WIDTH(POLY_TIMES5_W)
    ) u_add (
        .a  ({value[k], 2'b00}),
        .b  (POLY_TIMES5_W'(value[k])),
        .sum(times5[k])
    );
  end

endmodule
