// Admitted packets per tenant and direction

module mcx_admit_count
  import mcx_pkg::*;
#(
    parameter int unsigned COUNT_W = 16
) (
    input logic clk,
    input logic rst_n,

    input logic    [DIRS-1:0] admit_valid,
    input tenant_t [DIRS-1:0] admit_tenant,

    output logic [TENANTS-1:0][DIRS-1:0][COUNT_W-1:0] admitted_count
);

  logic    [DIRS-1:0] held_valid;
  tenant_t [DIRS-1:0] held_tenant;

  // Register the admissions
  // The count trails the buffer by one cycle, which only moves where a command falls between two
  // admissions, and keeps the buffer's stored handshake off the counter adders.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= '0;
    end else begin
      held_valid <= admit_valid;
    end
  end

  always_ff @(posedge clk) begin
    held_tenant <= admit_tenant;
  end

  // Count per tenant and direction
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admitted_count <= '0;
    end else begin
      for (int d = 0; d < DIRS; d++) begin
        if (held_valid[d]) begin
          admitted_count[held_tenant[d]][d] <= admitted_count[held_tenant[d]][d] + 1'b1;
        end
      end
    end
  end

endmodule
