// Maceio-IPsec engine

module mcx_top
  import mcx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host ingress
    input  logic [        DATA_W-1:0] host_in_tdata,
    input  logic [        KEEP_W-1:0] host_in_tkeep,
    input  logic                      host_in_tlast,
    input  logic [HOST_IN_USER_W-1:0] host_in_tuser,
    input  logic                      host_in_tvalid,
    output logic                      host_in_tready,

    // Network egress
    output logic [        DATA_W-1:0] net_out_tdata,
    output logic [        KEEP_W-1:0] net_out_tkeep,
    output logic                      net_out_tlast,
    output logic [NET_OUT_USER_W-1:0] net_out_tuser,
    output logic                      net_out_tvalid,
    input  logic                      net_out_tready,

    // Network ingress
    input  logic [       DATA_W-1:0] net_in_tdata,
    input  logic [       KEEP_W-1:0] net_in_tkeep,
    input  logic                     net_in_tlast,
    input  logic [NET_IN_USER_W-1:0] net_in_tuser,
    input  logic                     net_in_tvalid,
    output logic                     net_in_tready,

    // Host egress
    output logic [         DATA_W-1:0] host_out_tdata,
    output logic [         KEEP_W-1:0] host_out_tkeep,
    output logic                       host_out_tlast,
    output logic [HOST_OUT_USER_W-1:0] host_out_tuser,
    output logic                       host_out_tvalid,
    input  logic                       host_out_tready,

    // Host memory
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // Registers
    input  logic [LITE_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [LITE_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [LITE_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [LITE_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready
);

  localparam int unsigned IngressUserWidth = $bits(ingress_user_t);
  localparam int unsigned ReadSlots = 8;
  localparam int unsigned RingIndexWidth = 17;
  localparam int unsigned LookupCountWidth = 16;
  localparam int unsigned AccessStepWidth = 4;

  // Port numbers on the buffer
  localparam int unsigned HostSide = int'(DIR_OUT);
  localparam int unsigned NetSide = int'(DIR_IN);
  localparam int unsigned NetEgressPort = LANES;
  localparam int unsigned HostEgressPort = LANES + 1;
  localparam int unsigned ReleasePorts = 3;
  localparam int unsigned CommitRelease = 0;
  localparam int unsigned NetEgressRelease = 1;
  localparam int unsigned HostEgressRelease = 2;

  // ---------------------------------------------------------------------------------------------
  // Unit connections

  mcx_axis_if #(.USER_W(IngressUserWidth)) ingress_beat[DIRS] ();
  mcx_axis_if #(.USER_W(IngressUserWidth)) parsed_beat[DIRS] ();
  mcx_parse_if parse[DIRS] ();
  mcx_stored_if stored[DIRS] ();
  mcx_desc_if classified[DIRS] ();
  mcx_desc_if inbound_found ();
  mcx_desc_if lookup_desc ();
  mcx_desc_if retry_desc ();
  mcx_event_if classify_event[DIRS] ();
  mcx_event_if classify_events ();
  mcx_event_if cache_events ();
  mcx_event_if stats_events ();
  mcx_event_if seq_events ();
  mcx_expire_if lease_expire ();

  mcx_tenant_cfg_if tenant_cfg ();
  mcx_cache_cmd_if cache_cmd ();
  mcx_spi_cmd_if spi_cmd ();
  mcx_stats_rd_if stats_rd ();

  mcx_enq_if enq ();
  mcx_list_op_if list_op ();
  mcx_unpin_if unpin ();
  mcx_ctx_rd_if ctx_rd ();
  mcx_seq_dispatch_if seq_dispatch ();
  mcx_seq_commit_if seq_commit ();
  mcx_life_if life ();
  mcx_tag_if tag ();
  mcx_slot_fill_if slot_fill ();
  mcx_slot_wb_if slot_wb ();
  mcx_stat_if stat ();

  mcx_lane_job_if lane_job[LANES] ();
  mcx_lane_done_if lane_done[LANES] ();
  mcx_cell_wr_if lane_wr[LANES] ();
  mcx_cell_rd_if #(.SLOTS(ReadSlots)) cell_rd[XBAR_OUTPUTS] ();
  mcx_link_if walk[XBAR_OUTPUTS] ();
  mcx_page_free_if page_release[ReleasePorts] ();
  mcx_release_if net_release ();
  mcx_release_if host_release ();

  mcx_mem_rd_if fill_rd ();
  mcx_mem_rd_if cmd_rd ();
  mcx_mem_wr_if wb_wr ();
  mcx_mem_wr_if cpl_wr ();
  mcx_mem_wr_if event_wr ();
  mcx_mem_wr_if lease_wr ();

  // Registers and engine state
  global_cfg_t cfg;
  logic [RingIndexWidth-1:0] cmd_prod;
  logic [RingIndexWidth-1:0] cmd_cons;
  logic [RingIndexWidth-1:0] cpl_prod;
  logic [RingIndexWidth-1:0] cpl_cons;
  logic [RingIndexWidth-1:0] evt_prod;
  logic [RingIndexWidth-1:0] evt_cons;
  logic [31:0] events_lost;
  logic [DIRS-1:0][INGRESS_REASONS-1:0][63:0] ingress_counts;
  logic [ACCESS_COUNTERS-1:0][AccessStepWidth-1:0] access_step;
  logic [ACCESS_COUNTERS-1:0][31:0] access_count;
  logic engine_ready;
  logic engine_idle;
  logic engine_rst_n;
  logic release_q;
  logic parser_enable;
  logic cmd_busy;
  logic mem_error;
  logic stats_ready;

  // The command manager follows CMD_PROD against CMD_CONS, so the write strobe is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic cmd_doorbell;
  // verilator lint_on UNUSEDSIGNAL

  // Buffer state
  // Ingress reasons charge no tenant, and nothing at this level reads the page occupancy
  // verilator lint_off UNUSEDSIGNAL
  logic [PAGE_COUNT_W-1:0] buffer_occupancy[TENANTS][DIRS];
  tenant_t ingress_drop_tenant[DIRS];
  dir_e ingress_drop_dir[DIRS];
  // verilator lint_on UNUSEDSIGNAL
  logic [PAGE_COUNT_W-1:0] free_pages;
  logic [DIRS-1:0] ingress_drop_valid;
  ingress_reason_e ingress_drop_reason[DIRS];

  // Lookup accounting
  logic [DIRS-1:0] admit_valid;
  tenant_t [DIRS-1:0] admit_tenant;
  logic [TENANTS-1:0][DIRS-1:0][LookupCountWidth-1:0] admitted_count;
  logic [TENANTS-1:0][DIRS-1:0][LookupCountWidth-1:0] looked_up_count;

  // Frames and commit returns
  logic [DIRS-1:0] frame_start;
  logic [DIRS-1:0] frame_parsed;
  logic [DIRS-1:0] unsent_valid;
  logic [DIRS-1:0][PKT_LEN_W+1:0] unsent_bytes;
  logic return_valid;
  dir_e return_dir;
  pkt_len_t return_length;
  logic [DIRS-1:0] classify_lost;
  logic stats_lost;
  logic count_window;
  logic count_seq_read;
  logic count_seq_write;
  logic life_access;
  logic sa_stats_access;
  logic [XBAR_OUTPUTS-1:0] cell_read;
  logic [AccessStepWidth-1:0] cell_reads;
  logic desc_read;

  // Tenant flush between the command manager and the scheduler
  logic flush_valid;
  tenant_t flush_tenant;
  logic flush_drained;
  logic flush_unlooked_valid;
  tenant_t flush_unlooked_tenant;
  dir_e flush_unlooked_dir;

  // Flat outputs before the reset mask
  logic host_in_ready;
  logic net_in_ready;
  logic net_out_valid;
  logic host_out_valid;
  logic axi_awvalid;
  logic axi_wvalid;
  logic axi_bready;
  logic axi_arvalid;
  logic axi_rready;
  logic lite_bvalid;
  logic lite_rvalid;

  // ---------------------------------------------------------------------------------------------
  // Map the ingress sideband

  host_in_user_t host_user;
  net_in_user_t net_user;

  assign host_user = host_in_user_t'(host_in_tuser);
  assign net_user = net_in_user_t'(net_in_tuser);

  assign ingress_beat[HostSide].tdata = host_in_tdata;
  assign ingress_beat[HostSide].tkeep = host_in_tkeep;
  assign ingress_beat[HostSide].tlast = host_in_tlast;
  assign ingress_beat[HostSide].tvalid = host_in_tvalid;
  assign ingress_beat[HostSide].tuser = IngressUserWidth'(ingress_user_t
'{
          sof: host_user.sof,
          dir: DIR_OUT,
          tenant: host_user.tenant,
          sa: host_user.sa,
          sa_valid: host_user.sa_valid,
          policy: host_user.policy,
          error: host_user.error
      }
      );
  assign host_in_ready = ingress_beat[HostSide].tready;

  // Inbound frames are found by SPI, so the wire side carries no SA and no policy
  assign ingress_beat[NetSide].tdata = net_in_tdata;
  assign ingress_beat[NetSide].tkeep = net_in_tkeep;
  assign ingress_beat[NetSide].tlast = net_in_tlast;
  assign ingress_beat[NetSide].tvalid = net_in_tvalid;
  assign ingress_beat[NetSide].tuser = IngressUserWidth'(ingress_user_t
'{
          sof: net_user.sof,
          dir: DIR_IN,
          tenant: net_user.tenant,
          sa: '0,
          sa_valid: 1'b0,
          policy: POLICY_APPLY,
          error: net_user.error
      }
      );
  assign net_in_ready = ingress_beat[NetSide].tready;

  // ---------------------------------------------------------------------------------------------
  // Reset stage

  // Release the units one cycle after the port, on the edge where each lane leaves reset behind
  // its own reset register. Entry stays at once from the port, so no unit acts on its power-up
  // state while the port holds the reset. The cache takes release_q itself, not engine_rst_n, so
  // its reset tree starts at a register like those of the lanes. The register port stays on the
  // port reset, so it accepts an access in the first cycle after reset.
  always_ff @(posedge clk) begin
    release_q <= rst_n;
  end

  assign engine_rst_n  = rst_n && release_q;

  // ---------------------------------------------------------------------------------------------
  // Parsers, buffer and classifiers

  assign parser_enable = cfg.enable && engine_ready;

  for (genvar d = 0; d < DIRS; d++) begin : g_ingress
    mcx_parser u_parser (
        .clk    (clk),
        .rst_n  (engine_rst_n),
        .enable (parser_enable),
        .s_beat (ingress_beat[d]),
        .m_beat (parsed_beat[d]),
        .m_parse(parse[d])
    );

    mcx_classify u_classify (
        .clk       (clk),
        .rst_n     (engine_rst_n),
        .s_stored  (stored[d]),
        .s_cfg     (tenant_cfg),
        .m_desc    (classified[d]),
        .m_event   (classify_event[d]),
        .event_lost(classify_lost[d])
    );

    assign admit_valid[d]  = stored[d].valid && stored[d].ready;
    assign admit_tenant[d] = stored[d].pkt.tenant;
  end

  mcx_buf #(
      .RELEASE_PORTS(ReleasePorts),
      .RD_SLOTS     (ReadSlots)
  ) u_buf (
      .clk        (clk),
      .rst_n      (engine_rst_n),
      .beat_in    (parsed_beat),
      .parse_in   (parse),
      .stored     (stored),
      .lane_wr    (lane_wr),
      .cell_rd    (cell_rd),
      .walk       (walk),
      .release_in (page_release),
      .tenant_cfg (tenant_cfg),
      .reserve_out(cfg.reserve_out),
      .reserve_in (cfg.reserve_in),
      .occupancy  (buffer_occupancy),
      .free_pages (free_pages),
      .drop_valid (ingress_drop_valid),
      .drop_reason(ingress_drop_reason),
      .drop_tenant(ingress_drop_tenant),
      .drop_dir   (ingress_drop_dir)
  );

  // ---------------------------------------------------------------------------------------------
  // SPI lookup and context cache

  mcx_spi_lookup u_spi_lookup (
      .clk     (clk),
      .rst_n   (engine_rst_n),
      .in_desc (classified[NetSide]),
      .out_desc(inbound_found),
      .cmd     (spi_cmd)
  );

  mcx_desc_merge u_lookup_merge (
      .clk         (clk),
      .rst_n       (engine_rst_n),
      .flush_valid (flush_valid),
      .flush_tenant(flush_tenant),
      .outbound    (classified[HostSide]),
      .inbound     (inbound_found),
      .merged      (lookup_desc)
  );

  mcx_admit_count #(
      .COUNT_W(LookupCountWidth)
  ) u_admit_count (
      .clk           (clk),
      .rst_n         (engine_rst_n),
      .admit_valid   (admit_valid),
      .admit_tenant  (admit_tenant),
      .admitted_count(admitted_count)
  );

  mcx_sa_cache u_cache (
      .clk            (clk),
      .rst_n          (release_q),
      .ctx_base       (cfg.ctx_base),
      .ctx_epoch      (cfg.ctx_epoch),
      .cold_time      (cfg.cold_time),
      .set_way_limit  (cfg.set_way_limit),
      .lookup         (lookup_desc),
      .retry          (retry_desc),
      .enq            (enq),
      .list_op        (list_op),
      .unpin          (unpin),
      .dispatch       (ctx_rd),
      .cmd            (cache_cmd),
      .tenant_cfg     (tenant_cfg),
      .fill_mem       (fill_rd),
      .wb_mem         (wb_wr),
      .slot_fill      (slot_fill),
      .slot_wb        (slot_wb),
      .events         (cache_events),
      .looked_up_count(looked_up_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Scheduler, lanes and sequencing

  mcx_inflight_return u_inflight_return (
      .clk          (clk),
      .rst_n        (engine_rst_n),
      .unsent_valid (unsent_valid),
      .unsent_bytes (unsent_bytes),
      .return_valid (return_valid),
      .return_dir   (return_dir),
      .return_length(return_length)
  );

  mcx_sched u_sched (
      .clk                  (clk),
      .rst_n                (engine_rst_n),
      .drr_quantum          (cfg.drr_quantum),
      .inflight_out         (cfg.inflight_out),
      .inflight_in          (cfg.inflight_in),
      .tenant_cfg           (tenant_cfg),
      .enq                  (enq),
      .list_op              (list_op),
      .retry                (retry_desc),
      .ctx                  (ctx_rd),
      .seq                  (seq_dispatch),
      .life                 (life),
      .tag                  (tag),
      .lane                 (lane_job),
      .return_valid         (return_valid),
      .return_dir           (return_dir),
      .return_length        (return_length),
      .flush_valid          (flush_valid),
      .flush_tenant         (flush_tenant),
      .flush_drained        (flush_drained),
      .flush_unlooked_valid (flush_unlooked_valid),
      .flush_unlooked_tenant(flush_unlooked_tenant),
      .flush_unlooked_dir   (flush_unlooked_dir),
      .commit_valid         (stat.valid),
      .commit_tenant        (stat.update.tenant),
      .desc_read            (desc_read)
  );

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    mcx_gcm_lane u_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .lane_job (lane_job[l]),
        .link     (walk[l]),
        .rd       (cell_rd[l]),
        .wr       (lane_wr[l]),
        .lane_done(lane_done[l])
    );
  end

  mcx_seq_replay u_seq (
      .clk            (clk),
      .rst_n          (engine_rst_n),
      .ctx_base       (cfg.ctx_base),
      .seq_lease      (cfg.seq_lease),
      .dispatch       (seq_dispatch),
      .commit         (seq_commit),
      .fill           (slot_fill),
      .wb             (slot_wb),
      .lease_mem      (lease_wr),
      .expire         (lease_expire),
      .events         (seq_events),
      .count_window   (count_window),
      .count_seq_read (count_seq_read),
      .count_seq_write(count_seq_write)
  );

  // ---------------------------------------------------------------------------------------------
  // Commit and egress

  mcx_commit u_commit (
      .clk         (clk),
      .rst_n       (engine_rst_n),
      .dispatch    (tag),
      .lane_done   (lane_done),
      .seq         (seq_commit),
      .net_release (net_release),
      .host_release(host_release),
      .unpin       (unpin),
      .stat        (stat),
      .drop_free   (page_release[CommitRelease]),
      .unsent_valid(unsent_valid),
      .unsent_bytes(unsent_bytes)
  );

  mcx_egress #(
      .HOST(1'b0)
  ) u_net_egress (
      .clk       (clk),
      .rst_n     (engine_rst_n),
      .release_in(net_release),
      .cell_rd   (cell_rd[NetEgressPort]),
      .link      (walk[NetEgressPort]),
      .page_free (page_release[NetEgressRelease]),
      .tdata     (net_out_tdata),
      .tkeep     (net_out_tkeep),
      .tlast     (net_out_tlast),
      .tuser     (net_out_tuser),
      .tvalid    (net_out_valid),
      .tready    (net_out_tready)
  );

  mcx_egress #(
      .HOST(1'b1)
  ) u_host_egress (
      .clk       (clk),
      .rst_n     (engine_rst_n),
      .release_in(host_release),
      .cell_rd   (cell_rd[HostEgressPort]),
      .link      (walk[HostEgressPort]),
      .page_free (page_release[HostEgressRelease]),
      .tdata     (host_out_tdata),
      .tkeep     (host_out_tkeep),
      .tlast     (host_out_tlast),
      .tuser     (host_out_tuser),
      .tvalid    (host_out_valid),
      .tready    (host_out_tready)
  );

  // ---------------------------------------------------------------------------------------------
  // Statistics and events

  mcx_stats u_stats (
      .clk             (clk),
      .rst_n           (engine_rst_n),
      .evt_coal_count  (cfg.evt_coal_count),
      .evt_coal_timer  (cfg.evt_coal_timer),
      .life            (life),
      .stat            (stat),
      .fill            (slot_fill),
      .wb              (slot_wb),
      .expire          (lease_expire),
      .rd              (stats_rd),
      .events          (stats_events),
      .host_accept     (admit_valid[HostSide]),
      .host_drop_valid (ingress_drop_valid[HostSide]),
      .host_drop_reason(ingress_drop_reason[HostSide]),
      .net_accept      (admit_valid[NetSide]),
      .net_drop_valid  (ingress_drop_valid[NetSide]),
      .net_drop_reason (ingress_drop_reason[NetSide]),
      .ingress_counts  (ingress_counts),
      .event_lost      (stats_lost),
      .life_access     (life_access),
      .sa_stats_access (sa_stats_access),
      .ready           (stats_ready)
  );

  mcx_event_merge u_event_merge (
      .clk     (clk),
      .rst_n   (engine_rst_n),
      .outbound(classify_event[HostSide]),
      .inbound (classify_event[NetSide]),
      .cache   (cache_events),
      .merged  (classify_events)
  );

  mcx_event_wr u_event_wr (
      .clk            (clk),
      .rst_n          (engine_rst_n),
      .msi_enable     (cfg.msi_enable),
      .evt_base       (cfg.evt_base),
      .evt_size_log2  (cfg.evt_size_log2),
      .evt_cons       (evt_cons),
      .msi_addr       (cfg.msi_addr),
      .msi_data       (cfg.msi_data),
      .coal_count     (cfg.evt_coal_count),
      .coal_timer     (cfg.evt_coal_timer),
      .classify_events(classify_events),
      .stats_events   (stats_events),
      .seq_events     (seq_events),
      .classify_lost  (|classify_lost),
      .stats_lost     (stats_lost),
      .mem            (event_wr),
      .evt_prod       (evt_prod),
      .events_lost    (events_lost)
  );

  // ---------------------------------------------------------------------------------------------
  // Commands, memory and registers

  mcx_cmd_mgr u_cmd_mgr (
      .clk                  (clk),
      .rst_n                (engine_rst_n),
      .cfg                  (cfg),
      .engine_ready         (engine_ready),
      .cmd_prod             (cmd_prod),
      .cmd_cons             (cmd_cons),
      .cpl_cons             (cpl_cons),
      .cpl_prod             (cpl_prod),
      .busy                 (cmd_busy),
      .cmd_rd               (cmd_rd),
      .cpl_wr               (cpl_wr),
      .cache                (cache_cmd),
      .spi                  (spi_cmd),
      .tenant_cfg           (tenant_cfg),
      .stats                (stats_rd),
      .flush_valid          (flush_valid),
      .flush_tenant         (flush_tenant),
      .flush_drained        (flush_drained),
      .flush_unlooked_valid (flush_unlooked_valid),
      .flush_unlooked_tenant(flush_unlooked_tenant),
      .flush_unlooked_dir   (flush_unlooked_dir),
      .admitted_count       (admitted_count),
      .looked_up_count      (looked_up_count)
  );

  mcx_axi_master u_axi_master (
      .clk          (clk),
      .rst_n        (engine_rst_n),
      .fill_rd      (fill_rd),
      .cmd_rd       (cmd_rd),
      .wb_wr        (wb_wr),
      .cmd_wr       (cpl_wr),
      .event_wr     (event_wr),
      .lease_wr     (lease_wr),
      .mem_error    (mem_error),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (axi_rready)
  );

  mcx_engine_status u_status (
      .clk          (clk),
      .rst_n        (engine_rst_n),
      .frame_start  (frame_start),
      .frame_parsed (frame_parsed),
      .free_pages   (free_pages),
      .cmd_busy     (cmd_busy),
      .egress_busy  (net_out_valid || host_out_valid),
      .units_cleared(stats_ready),
      .idle         (engine_idle),
      .ready        (engine_ready)
  );

  mcx_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (lite_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (lite_rvalid),
      .s_axil_rready  (s_axil_rready),
      .cfg            (cfg),
      .cmd_doorbell   (cmd_doorbell),
      .cmd_prod       (cmd_prod),
      .cpl_cons       (cpl_cons),
      .evt_cons       (evt_cons),
      .status_idle    (engine_idle),
      .status_cmd_busy(cmd_busy),
      .status_ready   (engine_ready),
      .mem_error_set  (mem_error),
      .cmd_cons       (cmd_cons),
      .cpl_prod       (cpl_prod),
      .evt_prod       (evt_prod),
      .events_lost    (events_lost),
      .ingress_count  (ingress_counts),
      .access_count   (access_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Frame tracking and access counters

  assign frame_start[HostSide] = host_in_tvalid && host_in_tready && host_user.sof;
  assign frame_start[NetSide]  = net_in_tvalid && net_in_tready && net_user.sof;

  for (genvar d = 0; d < DIRS; d++) begin : g_parsed
    assign frame_parsed[d] = parse[d].valid && parse[d].ready;
  end

  for (genvar o = 0; o < XBAR_OUTPUTS; o++) begin : g_cell_read
    assign cell_read[o] = cell_rd[o].resp_valid;
  end

  // Add up cell reads over the crossbar outputs
  always_comb begin
    cell_reads = '0;
    for (int o = 0; o < XBAR_OUTPUTS; o++) begin
      cell_reads = cell_reads + AccessStepWidth'(cell_read[o]);
    end
  end

  // Assemble the access steps
  always_comb begin
    access_step = '0;
    access_step[ACCESS_CYCLES] = AccessStepWidth'(1);
    access_step[ACCESS_BANK_READS] = cell_reads;
    // The buffer does not report its bank writes, so this counter stays at zero
    access_step[ACCESS_BANK_WRITES] = '0;
    access_step[ACCESS_WINDOW] = AccessStepWidth'(count_window);
    access_step[ACCESS_SEQ_READS] = AccessStepWidth'(count_seq_read);
    access_step[ACCESS_SEQ_WRITES] = AccessStepWidth'(count_seq_write);
    access_step[ACCESS_DESC_READS] = AccessStepWidth'(desc_read);
    access_step[ACCESS_DESC_WRITES] = AccessStepWidth'(enq.valid && enq.ready);
    access_step[ACCESS_LIFETIME] = AccessStepWidth'(life_access);
    access_step[ACCESS_SA_STATS] = AccessStepWidth'(sa_stats_access);
    access_step[ACCESS_CRYPTO_READS] = AccessStepWidth'(ctx_rd.req_valid);
  end

  mcx_access_count #(
      .STEP_W(AccessStepWidth)
  ) u_access_count (
      .clk  (clk),
      .rst_n(engine_rst_n),
      .step (access_step),
      .count(access_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Flat port handshakes

  // Mask every valid and ready with the reset, because a unit's registered valid still holds its
  // old value in the first cycle of a reset
  assign host_in_tready = rst_n && host_in_ready;
  assign net_in_tready = rst_n && net_in_ready;
  assign net_out_tvalid = rst_n && net_out_valid;
  assign host_out_tvalid = rst_n && host_out_valid;
  assign m_axi_awvalid = rst_n && axi_awvalid;
  assign m_axi_wvalid = rst_n && axi_wvalid;
  assign m_axi_bready = rst_n && axi_bready;
  assign m_axi_arvalid = rst_n && axi_arvalid;
  assign m_axi_rready = rst_n && axi_rready;
  assign s_axil_bvalid = rst_n && lite_bvalid;
  assign s_axil_rvalid = rst_n && lite_rvalid;

endmodule
