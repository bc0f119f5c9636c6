// Per-tenant drop summaries
module mcx_stats_summary
  import mcx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [15:0] coal_count,
    input logic [23:0] coal_timer,

    input logic         drop_valid,
    input tenant_t      drop_tenant,
    input drop_reason_e drop_reason,

    output logic                summary_valid,
    input  logic                summary_ready,
    output tenant_t             summary_tenant,
    output logic         [31:0] summary_count,
    output drop_reason_e        summary_reason
);

  // Stamps are one bit wider than the timer, so an age is exact until the scan comes round
  localparam int unsigned StampWidth = 25;

  typedef logic [StampWidth-1:0] stamp_t;

  logic         [TENANTS-1:0][31:0] count;
  drop_reason_e [TENANTS-1:0]       first_reason;
  stamp_t       [TENANTS-1:0]       first_stamp;
  logic         [TENANTS-1:0]       due;
  stamp_t                           now;
  tenant_t                          scan;
  stamp_t                           scan_age;
  logic                             scan_due;
  tenant_t                          pick;
  // verilator lint_off UNUSEDSIGNAL
  logic         [TENANTS-1:0]       pick_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic                             load;
  logic         [       31:0]       drop_count_next;

  // Cycle stamp and timer scan, one tenant per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now  <= '0;
      scan <= '0;
    end else begin
      now  <= now + 1'b1;
      scan <= scan + 1'b1;
    end
  end

  assign scan_age = now - first_stamp[scan];
  assign scan_due = count[scan] != '0 && scan_age >= StampWidth'(coal_timer);
  assign drop_count_next = count[drop_tenant] + 32'd1;

  // Pick a due tenant once the output is free
  mcx_arb_rr #(
      .N(TENANTS)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (due),
      .advance    (load),
      .grant      (pick_grant),
      .grant_index(pick)
  );

  assign load = |due && (!summary_valid || summary_ready);

  // Count drops, and restart a tenant that is summarized in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      due   <= '0;
    end else begin
      if (scan_due) begin
        due[scan] <= 1'b1;
      end
      if (load) begin
        count[pick] <= '0;
        due[pick]   <= 1'b0;
      end
      if (drop_valid) begin
        if (load && pick == drop_tenant) begin
          count[drop_tenant] <= 32'd1;
          due[drop_tenant]   <= coal_count <= 16'd1;
        end else begin
          count[drop_tenant] <= drop_count_next;
          if (drop_count_next >= 32'(coal_count)) begin
            due[drop_tenant] <= 1'b1;
          end
        end
      end
    end
  end

  // First drop of a window sets its reason and stamp
  always_ff @(posedge clk) begin
    if (drop_valid && (count[drop_tenant] == '0 || (load && pick == drop_tenant))) begin
      first_reason[drop_tenant] <= drop_reason;
      first_stamp[drop_tenant]  <= now;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      summary_valid <= 1'b0;
    end else if (load) begin
      summary_valid <= 1'b1;
    end else if (summary_ready) begin
      summary_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      summary_tenant <= pick;
      summary_count  <= count[pick];
      summary_reason <= first_reason[pick];
    end
  end

endmodule
