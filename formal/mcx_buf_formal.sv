// Buffer page and quota proof harness

module mcx_buf_formal
  import mcx_pkg::*;
#(
    parameter int unsigned REQUESTERS   = 2,
    parameter int unsigned TENANT_COUNT = 4,
    parameter int unsigned PAGE_TOTAL   = 16
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic        [  REQUESTERS-1:0] alloc_req,
    input tenant_t                        alloc_tenant  [REQUESTERS],
    input dir_e                           alloc_dir     [REQUESTERS],
    input logic                           cfg_valid,
    input tenant_t                        cfg_tenant,
    input tenant_cfg_t                    cfg,
    input logic        [PAGE_COUNT_W-1:0] reserve_out,
    input logic        [PAGE_COUNT_W-1:0] reserve_in,
    input logic                           release_accept,
    input tenant_t                        release_tenant,
    input dir_e                           release_dir,
    input logic        [PAGE_COUNT_W-1:0] release_pages,
    input page_t                          release_head,
    input page_t                          release_tail,
    input page_t                          link_rd_next
);

  logic initialized = 1'b0;
  logic free_valid;
  page_t free_page;
  logic free_pop;
  logic [PAGE_COUNT_W-1:0] free_count;
  logic [PAGE_COUNT_W-1:0] occupancy[TENANT_COUNT][DIRS];
  // verilator lint_off UNUSEDSIGNAL
  logic link_wr_en;
  page_t link_wr_page;
  page_t link_wr_next;
  logic link_rd_en;
  page_t link_rd_page;
  // verilator lint_on UNUSEDSIGNAL

  mcx_alloc_if alloc[REQUESTERS] ();
  mcx_tenant_cfg_if tenant_cfg ();

  for (genvar r = 0; r < REQUESTERS; r++) begin : g_req
    assign alloc[r].req = alloc_req[r];
    assign alloc[r].tenant = alloc_tenant[r];
    assign alloc[r].dir = alloc_dir[r];
  end

  assign tenant_cfg.valid = cfg_valid;
  assign tenant_cfg.tenant = cfg_tenant;
  assign tenant_cfg.cfg = cfg;

  // Start in reset
  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    if (!initialized) begin
      assume (!rst_n);
    end
  end

  // Name only the tenants that exist at this size
  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      assume (alloc_tenant[r] < tenant_t'(TENANT_COUNT));
    end
    assume (cfg_tenant < tenant_t'(TENANT_COUNT));
    assume (release_tenant < tenant_t'(TENANT_COUNT));
  end

  // Release only pages charged to the same tenant and direction
  always_comb begin
    if (rst_n && release_accept) begin
      assume (release_pages <= occupancy[release_tenant][release_dir]);
    end
  end

  mcx_admission #(
      .REQUESTERS  (REQUESTERS),
      .TENANT_COUNT(TENANT_COUNT),
      .PAGE_TOTAL  (PAGE_TOTAL)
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
      .release_tenant(release_tenant),
      .release_dir(release_dir),
      .release_pages(release_pages),
      .occupancy(occupancy)
  );

  // Link RAM reads come back as any page, because counts never depend on page numbers
  mcx_free_list #(
      .PAGE_TOTAL(PAGE_TOTAL)
  ) u_free_list (
      .clk(clk),
      .rst_n(rst_n),
      .splice_accept(release_accept),
      .splice_head(release_head),
      .splice_tail(release_tail),
      .splice_pages(release_pages),
      .link_wr_en(link_wr_en),
      .link_wr_page(link_wr_page),
      .link_wr_next(link_wr_next),
      .link_rd_en(link_rd_en),
      .link_rd_page(link_rd_page),
      .link_rd_next(link_rd_next),
      .free_valid(free_valid),
      .free_page(free_page),
      .free_pop(free_pop),
      .free_count(free_count)
  );

  // Sum the charged pages
  int unsigned charged;
  int unsigned held;

  always_comb begin
    charged = 0;
    for (int t = 0; t < TENANT_COUNT; t++) begin
      for (int d = 0; d < DIRS; d++) begin
        charged += int'(occupancy[t][d]);
      end
    end
  end

  // Count free pages by where they wait
  assign held = int'(PAGE_TOTAL) - int'(u_free_list.fresh_next) + int'(u_free_list.list_count) +
      int'(u_free_list.fifo_count);

  // Conservation
  always_comb begin
    if (rst_n) begin
      a_pages_conserved : assert (charged + int'(free_count) == PAGE_TOTAL);
      a_free_counted : assert (held == int'(free_count));
      a_fresh_in_range : assert (u_free_list.fresh_next <= PAGE_COUNT_W'(PAGE_TOTAL));
      a_prefetch_in_range : assert (u_free_list.fifo_count <= 3'd4);
    end
  end

  // Reach a full buffer, a refused request and a recycled page
  always_comb begin
    if (rst_n) begin
      c_all_charged : cover (free_count == '0);
      c_at_quota : cover (|alloc_req && !u_admission.within_quota && u_admission.grant_used != '0);
      c_recycled : cover (free_pop && u_free_list.fresh_next == PAGE_COUNT_W'(PAGE_TOTAL));
    end
  end

endmodule
