// Packet buffer banks, links and free list

module mcx_pkt_buf
  import mcx_pkg::*;
#(
    parameter int unsigned INGRESS  = 2,
    parameter int unsigned RD_SLOTS = 8
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
           mcx_cell_wr_if.sink                         ingress_wr  [     INGRESS],
           mcx_cell_wr_if.sink                         lane_wr     [       LANES],
           mcx_cell_rd_if.server                       cell_rd     [XBAR_OUTPUTS],
           mcx_link_if.write_server                    chain_wr    [     INGRESS],
           mcx_link_if.walk_server                     walk        [XBAR_OUTPUTS],
    // Chain release
    input  logic                                       splice_valid,
    output logic                                       splice_ready,
    input  page_t                                      splice_head,
    input  page_t                                      splice_tail,
    input  logic                    [PAGE_COUNT_W-1:0] splice_pages,
    // Free pages for admission
    output logic                                       free_valid,
    output page_t                                      free_page,
    input  logic                                       free_pop,
    output logic                    [PAGE_COUNT_W-1:0] free_count
);

  localparam int unsigned WRITERS = INGRESS + LANES;

  // Writers, ingress first
  logic cycle_odd;
  logic [WRITERS-1:0] wr_valid;
  logic [WRITERS-1:0] wr_ready;
  page_t wr_page[WRITERS];
  logic [WRITERS-1:0] wr_cell;
  logic [CELL_W-1:0] wr_data[WRITERS];

  for (genvar w = 0; w < INGRESS; w++) begin : g_ingress
    assign wr_valid[w] = ingress_wr[w].valid;
    assign wr_page[w] = ingress_wr[w].page;
    assign wr_cell[w] = ingress_wr[w].cell_sel;
    assign wr_data[w] = ingress_wr[w].data;
    assign ingress_wr[w].ready = wr_ready[w];
  end

  for (genvar w = 0; w < LANES; w++) begin : g_lane
    assign wr_valid[INGRESS+w] = lane_wr[w].valid;
    assign wr_page[INGRESS+w] = lane_wr[w].page;
    assign wr_cell[INGRESS+w] = lane_wr[w].cell_sel;
    assign wr_data[INGRESS+w] = lane_wr[w].data;
    assign lane_wr[w].ready = wr_ready[INGRESS+w];
  end

  // Bank write arbitration and phase
  logic [BANKS-1:0] wr_en_q;
  logic [BANK_ADDR_W-1:0] wr_addr_q[BANKS];
  logic [CELL_W-1:0] wr_data_q[BANKS];

  mcx_buf_wr_arb #(
      .INGRESS(INGRESS)
  ) u_wr_arb (
      .clk(clk),
      .rst_n(rst_n),
      .cycle_odd(cycle_odd),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_page(wr_page),
      .wr_cell(wr_cell),
      .wr_data(wr_data),
      .wr_en_q(wr_en_q),
      .wr_addr_q(wr_addr_q),
      .wr_data_q(wr_data_q)
  );

  // Banks
  logic [BANKS-1:0] rd_en;
  logic [BANK_ADDR_W-1:0] rd_addr[BANKS];
  logic [CELL_W-1:0] rd_data[BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    mcx_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(CELL_W)
    ) u_bank (
        .clk(clk),
        .en(wr_en_q[b] || rd_en[b]),
        .we(wr_en_q[b]),
        .addr(wr_en_q[b] ? wr_addr_q[b] : rd_addr[b]),
        .wdata(wr_data_q[b]),
        .rdata(rd_data[b])
    );
  end

  // Read crossbar
  mcx_xbar #(
      .WINDOW(RD_SLOTS)
  ) u_xbar (
      .clk(clk),
      .rst_n(rst_n),
      .cycle_odd(cycle_odd),
      .rd(cell_rd),
      .bank_rd_en(rd_en),
      .bank_rd_addr(rd_addr),
      .bank_rd_data(rd_data)
  );

  // Links, free list and chain walks
  logic [INGRESS-1:0] chain_valid;
  logic [INGRESS-1:0] chain_ready;
  page_t chain_page[INGRESS];
  page_t chain_next[INGRESS];
  // Link writes are read only by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic splice_accept;
  logic link_wr_en;
  page_t link_wr_page;
  page_t link_wr_next;
  // verilator lint_on UNUSEDSIGNAL
  logic [XBAR_OUTPUTS-1:0] walk_req;
  logic [XBAR_OUTPUTS-1:0] walk_grant;
  page_t walk_page[XBAR_OUTPUTS];
  logic [XBAR_OUTPUTS-1:0] walk_resp_valid;
  page_t walk_resp_next;

  for (genvar w = 0; w < INGRESS; w++) begin : g_chain
    assign chain_valid[w] = chain_wr[w].wr_valid;
    assign chain_page[w] = chain_wr[w].wr_page;
    assign chain_next[w] = chain_wr[w].wr_next;
    assign chain_wr[w].wr_ready = chain_ready[w];
  end

  for (genvar o = 0; o < XBAR_OUTPUTS; o++) begin : g_walk
    assign walk_req[o] = walk[o].rd_valid;
    assign walk_page[o] = walk[o].rd_page;
    assign walk[o].rd_ready = walk_grant[o];
    assign walk[o].rd_resp_valid = walk_resp_valid[o];
    assign walk[o].rd_next = walk_resp_next;
  end

  mcx_buf_links #(
      .INGRESS(INGRESS)
  ) u_links (
      .clk(clk),
      .rst_n(rst_n),
      .chain_valid(chain_valid),
      .chain_ready(chain_ready),
      .chain_page(chain_page),
      .chain_next(chain_next),
      .splice_valid(splice_valid),
      .splice_ready(splice_ready),
      .splice_accept(splice_accept),
      .splice_head(splice_head),
      .splice_tail(splice_tail),
      .splice_pages(splice_pages),
      .free_valid(free_valid),
      .free_page(free_page),
      .free_pop(free_pop),
      .free_count(free_count),
      .link_wr_en(link_wr_en),
      .link_wr_page(link_wr_page),
      .link_wr_next(link_wr_next),
      .walk_req(walk_req),
      .walk_grant(walk_grant),
      .walk_page(walk_page),
      .walk_resp_valid(walk_resp_valid),
      .walk_resp_next(walk_resp_next)
  );

endmodule
