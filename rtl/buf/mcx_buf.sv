// Packet buffer unit

module mcx_buf
  import mcx_pkg::*;
#(
    parameter int unsigned RELEASE_PORTS = 3,
    parameter int unsigned RD_SLOTS = 8
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Ingress streams, 0 from the host, 1 from the network
           mcx_axis_if.sink                           beat_in    [         DIRS],
           mcx_parse_if.sink                          parse_in   [         DIRS],
           mcx_stored_if.source                       stored     [         DIRS],
    // Lanes and egress ports
           mcx_cell_wr_if.sink                        lane_wr    [        LANES],
           mcx_cell_rd_if.server                      cell_rd    [ XBAR_OUTPUTS],
           mcx_link_if.walk_server                    walk       [ XBAR_OUTPUTS],
           mcx_page_free_if.sink                      release_in [RELEASE_PORTS],
    // Configuration
           mcx_tenant_cfg_if.sink                     tenant_cfg,
    input  logic                   [PAGE_COUNT_W-1:0] reserve_out,
    input  logic                   [PAGE_COUNT_W-1:0] reserve_in,
    // Occupancy and ingress drops
    output logic                   [PAGE_COUNT_W-1:0] occupancy  [      TENANTS][DIRS],
    output logic                   [PAGE_COUNT_W-1:0] free_pages,
    output logic                   [        DIRS-1:0] drop_valid,
    output ingress_reason_e                           drop_reason[         DIRS],
    output tenant_t                                   drop_tenant[         DIRS],
    output dir_e                                      drop_dir   [         DIRS]
);

  localparam int unsigned RELEASERS = RELEASE_PORTS + DIRS;
  localparam int unsigned ReleaserWidth = $clog2(RELEASERS);
  localparam int unsigned ReleaseSlots = 2 ** ReleaserWidth;

  mcx_alloc_if alloc[DIRS] ();
  mcx_link_if chain[DIRS] ();
  mcx_cell_wr_if ingress_cells[DIRS] ();
  mcx_page_free_if drop_free[DIRS] ();

  // Ingress writers
  for (genvar d = 0; d < DIRS; d++) begin : g_writer
    mcx_ingress_wr u_writer (
        .clk(clk),
        .rst_n(rst_n),
        .beat_in(beat_in[d]),
        .parse_in(parse_in[d]),
        .alloc(alloc[d]),
        .link_wr(chain[d]),
        .cell_wr(ingress_cells[d]),
        .drop_free(drop_free[d]),
        .stored(stored[d]),
        .drop_valid(drop_valid[d]),
        .drop_reason(drop_reason[d]),
        .drop_tenant(drop_tenant[d]),
        .drop_dir(drop_dir[d])
    );
  end

  // Releases from commit, egress and ingress drops
  logic [RELEASERS-1:0] release_valid;
  logic [RELEASERS-1:0] release_grant;
  logic [ReleaserWidth-1:0] release_index;
  page_t release_head[ReleaseSlots];
  page_t release_tail[ReleaseSlots];
  logic [PAGE_COUNT_W-1:0] release_pages[ReleaseSlots];
  tenant_t release_tenant[ReleaseSlots];
  dir_e release_dir[ReleaseSlots];
  logic splice_ready;
  logic release_accept;

  for (genvar r = 0; r < RELEASE_PORTS; r++) begin : g_release
    assign release_valid[r] = release_in[r].valid;
    assign release_head[r] = release_in[r].head;
    assign release_tail[r] = release_in[r].tail;
    assign release_pages[r] = release_in[r].pages;
    assign release_tenant[r] = release_in[r].tenant;
    assign release_dir[r] = release_in[r].dir;
    assign release_in[r].ready = release_grant[r] && splice_ready;
  end

  for (genvar d = 0; d < DIRS; d++) begin : g_drop
    assign release_valid[RELEASE_PORTS+d] = drop_free[d].valid;
    assign release_head[RELEASE_PORTS+d] = drop_free[d].head;
    assign release_tail[RELEASE_PORTS+d] = drop_free[d].tail;
    assign release_pages[RELEASE_PORTS+d] = drop_free[d].pages;
    assign release_tenant[RELEASE_PORTS+d] = drop_free[d].tenant;
    assign release_dir[RELEASE_PORTS+d] = drop_free[d].dir;
    assign drop_free[d].ready = release_grant[RELEASE_PORTS+d] && splice_ready;
  end

  // Pad the select to a power of two, so every grant index reads a defined entry
  for (genvar r = RELEASERS; r < ReleaseSlots; r++) begin : g_release_pad
    assign release_head[r] = '0;
    assign release_tail[r] = '0;
    assign release_pages[r] = '0;
    assign release_tenant[r] = '0;
    assign release_dir[r] = DIR_OUT;
  end

  mcx_arb_rr #(
      .N(RELEASERS)
  ) u_release_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(release_valid),
      .advance(release_accept),
      .grant(release_grant),
      .grant_index(release_index)
  );

  assign release_accept = |release_valid && splice_ready;

  // Admission
  logic  free_valid;
  page_t free_page;
  logic  free_pop;

  mcx_admission #(
      .REQUESTERS(DIRS)
  ) u_admission (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(alloc),
      .tenant_cfg(tenant_cfg),
      .reserve_out(reserve_out),
      .reserve_in(reserve_in),
      .free_valid(free_valid),
      .free_page(free_page),
      .free_pop(free_pop),
      .release_accept(release_accept),
      .release_tenant(release_tenant[release_index]),
      .release_dir(release_dir[release_index]),
      .release_pages(release_pages[release_index]),
      .occupancy(occupancy)
  );

  // Banks, links, free list and crossbar
  mcx_pkt_buf #(
      .INGRESS (DIRS),
      .RD_SLOTS(RD_SLOTS)
  ) u_pkt_buf (
      .clk(clk),
      .rst_n(rst_n),
      .ingress_wr(ingress_cells),
      .lane_wr(lane_wr),
      .cell_rd(cell_rd),
      .chain_wr(chain),
      .walk(walk),
      .splice_valid(|release_valid),
      .splice_ready(splice_ready),
      .splice_head(release_head[release_index]),
      .splice_tail(release_tail[release_index]),
      .splice_pages(release_pages[release_index]),
      .free_valid(free_valid),
      .free_page(free_page),
      .free_pop(free_pop),
      .free_count(free_pages)
  );

endmodule
