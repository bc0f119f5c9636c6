// Engine port check from unknown state

module tb_gls_reset_chk (
    input logic clk,
    input logic rst_n,
    input logic host_in_tready,
    input logic net_out_tvalid,
    input logic net_in_tready,
    input logic host_out_tvalid,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bready,
    input logic m_axi_arvalid,
    input logic m_axi_rready,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid
);
  localparam int CONTROLS = 14;
  localparam int REPORTS_MAX = 20;
  localparam string NAMES[CONTROLS] = '{
      "host_in_tready",
      "net_out_tvalid",
      "net_in_tready",
      "host_out_tvalid",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "m_axi_arvalid",
      "m_axi_rready",
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_arready",
      "s_axil_rvalid"
  };

  logic [CONTROLS-1:0] controls;
  logic sampled_rst_n = 1'bx;
  bit reset_seen;
  bit in_reset;
  longint unsigned edges;
  longint unsigned edges_in_reset;
  longint unsigned edges_after_reset;
  longint unsigned unknown_count;
  longint unsigned high_count;
  int reports;

  assign controls = {
    s_axil_rvalid,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_wready,
    s_axil_awready,
    m_axi_rready,
    m_axi_arvalid,
    m_axi_bready,
    m_axi_wvalid,
    m_axi_awvalid,
    host_out_tvalid,
    net_in_tready,
    net_out_tvalid,
    host_in_tready
  };

  // Take reset as the flops of the engine saw it
  always @(posedge clk) begin
    sampled_rst_n <= rst_n;
    edges <= edges + 1;
  end

  function automatic void report(string message);
    if (reports < REPORTS_MAX) tb_top_pkg::fail($sformatf("reset check: %s", message));
    else tb_top_pkg::error_count++;
    reports++;
  endfunction

  // Check between edges, once the outputs of the last edge have settled. Outputs must be low
  // only while rst_n is low after an edge has sampled it, because the first cycle after rst_n
  // rises already accepts AXI4-Lite writes and reads.
  always @(negedge clk) begin
    in_reset = rst_n === 1'b0 && sampled_rst_n === 1'b0;
    if (sampled_rst_n === 1'b0) reset_seen = 1;
    if (reset_seen) begin
      if (in_reset) edges_in_reset++;
      else edges_after_reset++;
      for (int i = 0; i < CONTROLS; i++) begin
        if ($isunknown(controls[i])) begin
          unknown_count++;
          report($sformatf("%s is %b at edge %0d, %s", NAMES[i], controls[i], edges,
                           in_reset ? "in reset" : "after reset"));
        end else if (in_reset && controls[i]) begin
          high_count++;
          report($sformatf("%s is high in reset at edge %0d", NAMES[i], edges));
        end
      end
    end
  end

  // Summarize, and fail a run that never reset the engine
  final begin
    if (edges_in_reset == 0) tb_top_pkg::fail("reset check: the engine was never reset");
    $display("reset check: %0d edges in reset, %0d after, %0d unknown and %0d high-in-reset controls",
             edges_in_reset, edges_after_reset, unknown_count, high_count);
  end

endmodule
