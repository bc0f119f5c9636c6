// Tenant SA ranges and buffer minimums

module mcx_cmd_tenants
  import mcx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Registered read
    input  tenant_t                    read_tenant,
    output sa_t                        sa_base,
    output logic    [          SA_W:0] sa_count,
    output logic    [PAGE_COUNT_W-1:0] buf_min,

    // Sum of every tenant's minimum
    output logic [PAGE_COUNT_W+TENANT_W-1:0] buf_min_total,

    // Write from TENANT_SET
    input logic                       write_valid,
    input tenant_t                    write_tenant,
    input sa_t                        write_sa_base,
    input logic    [          SA_W:0] write_sa_count,
    input logic    [PAGE_COUNT_W-1:0] write_buf_min
);

  sa_t table_base[TENANTS];
  logic [SA_W:0] table_count[TENANTS];
  logic [PAGE_COUNT_W-1:0] table_min[TENANTS];

  // After reset every range is empty and no minimum is held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TENANTS; t++) begin
        table_base[t]  <= '0;
        table_count[t] <= '0;
        table_min[t]   <= '0;
      end
      buf_min_total <= '0;
    end else if (write_valid) begin
      table_base[write_tenant] <= write_sa_base;
      table_count[write_tenant] <= write_sa_count;
      table_min[write_tenant] <= write_buf_min;
      buf_min_total <= buf_min_total - (PAGE_COUNT_W + TENANT_W)'(table_min[write_tenant]) +
          (PAGE_COUNT_W + TENANT_W)'(write_buf_min);
    end
  end

  always_ff @(posedge clk) begin
    sa_base  <= table_base[read_tenant];
    sa_count <= table_count[read_tenant];
    buf_min  <= table_min[read_tenant];
  end

endmodule
