// Port check bound to the engine

bind mcx_top tb_gls_reset_chk u_gls_reset_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .host_in_tready (host_in_tready),
    .net_out_tvalid (net_out_tvalid),
    .net_in_tready  (net_in_tready),
    .host_out_tvalid(host_out_tvalid),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_bready   (m_axi_bready),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_rready   (m_axi_rready),
    .s_axil_awready (s_axil_awready),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rvalid  (s_axil_rvalid)
);
