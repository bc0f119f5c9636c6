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
  localparam int unsigned LINK_WRITERS = INGRESS + 1;
  localparam int unsigned SPLICE = INGRESS;
  localparam int unsigned WalkerWidth = $clog2(XBAR_OUTPUTS);
  localparam int unsigned LinkWriterWidth = $clog2(LINK_WRITERS);

  logic cycle_odd;

  // Bank phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_odd <= 1'b0;
    end else begin
      cycle_odd <= !cycle_odd;
    end
  end

  // Writers, ingress first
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

  // Bank write arbitration one cycle ahead of the write phase
  logic [WRITERS-1:0] bank_grant[BANKS];
  logic [BANKS-1:0] wr_en_q;
  logic [BANK_ADDR_W-1:0] wr_addr_q[BANKS];
  logic [CELL_W-1:0] wr_data_q[BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_wr_arb
    localparam logic [BANK_W-1:0] Bank = BANK_W'(b);
    logic [WRITERS-1:0] eligible;
    logic [INGRESS-1:0] ingress_grant;
    logic [LANES-1:0] lane_grant;
    logic ingress_any;
    logic [$clog2(INGRESS)-1:0] ingress_index;
    logic [$clog2(LANES)-1:0] lane_index;
    logic [$clog2(WRITERS)-1:0] winner;

    for (genvar w = 0; w < WRITERS; w++) begin : g_elig
      assign eligible[w] = wr_valid[w] && cell_bank(
          wr_page[w], wr_cell[w]
      ) == Bank && Bank[0] == cycle_odd;
    end

    assign ingress_any = |eligible[INGRESS-1:0];

    mcx_arb_rr #(
        .N(INGRESS)
    ) u_ingress (
        .clk(clk),
        .rst_n(rst_n),
        .req(eligible[INGRESS-1:0]),
        .advance(1'b1),
        .grant(ingress_grant),
        .grant_index(ingress_index)
    );

    mcx_arb_rr #(
        .N(LANES)
    ) u_lanes (
        .clk(clk),
        .rst_n(rst_n),
        .req(eligible[WRITERS-1:INGRESS]),
        .advance(!ingress_any),
        .grant(lane_grant),
        .grant_index(lane_index)
    );

    assign bank_grant[b] = ingress_any ? {{LANES{1'b0}}, ingress_grant} : {lane_grant, {INGRESS{1'b0}}};
    assign winner = ingress_any ? $clog2(
        WRITERS
    )'(ingress_index) : $clog2(
        WRITERS
    )'(lane_index) + $clog2(
        WRITERS
    )'(INGRESS);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_en_q[b] <= 1'b0;
      end else begin
        wr_en_q[b] <= |eligible;
      end
    end

    always_ff @(posedge clk) begin
      if (|eligible) begin
        wr_addr_q[b] <= page_bank_addr(wr_page[winner]);
        wr_data_q[b] <= wr_data[winner];
      end
    end
  end

  always_comb begin
    wr_ready = '0;
    for (int b = 0; b < BANKS; b++) begin
      wr_ready = wr_ready | bank_grant[b];
    end
  end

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

  // Link writes: chain links from the ingress writers and free-list splices
  logic [LINK_WRITERS-1:0] link_req;
  logic [LINK_WRITERS-1:0] link_grant;
  logic [LinkWriterWidth-1:0] link_index;
  page_t link_wr_page_in[LINK_WRITERS];
  page_t link_wr_next_in[LINK_WRITERS];
  logic splice_accept;
  logic splice_write;
  page_t splice_page;
  page_t splice_next;
  logic link_wr_en;
  page_t link_wr_page;
  page_t link_wr_next;

  for (genvar w = 0; w < INGRESS; w++) begin : g_chain
    assign link_req[w] = chain_wr[w].wr_valid;
    assign link_wr_page_in[w] = chain_wr[w].wr_page;
    assign link_wr_next_in[w] = chain_wr[w].wr_next;
    assign chain_wr[w].wr_ready = link_grant[w];
  end

  assign link_req[SPLICE] = splice_valid;
  assign link_wr_page_in[SPLICE] = splice_page;
  assign link_wr_next_in[SPLICE] = splice_next;
  assign splice_ready = link_grant[SPLICE];
  assign splice_accept = splice_valid && splice_ready;

  mcx_arb_rr #(
      .N(LINK_WRITERS)
  ) u_link_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(link_req),
      .advance(1'b1),
      .grant(link_grant),
      .grant_index(link_index)
  );

  // A splice onto an empty list only moves the head, so it writes no link
  assign link_wr_en   = |link_grant && (link_index != LinkWriterWidth'(SPLICE) || splice_write);
  assign link_wr_page = link_wr_page_in[link_index];
  assign link_wr_next = link_wr_next_in[link_index];

  // Free list on the allocator copy
  logic  alloc_rd_en;
  page_t alloc_rd_page;
  page_t alloc_rd_next;

  mcx_free_list u_free (
      .clk(clk),
      .rst_n(rst_n),
      .splice_accept(splice_accept),
      .splice_head(splice_head),
      .splice_tail(splice_tail),
      .splice_pages(splice_pages),
      .link_wr_en(splice_write),
      .link_wr_page(splice_page),
      .link_wr_next(splice_next),
      .link_rd_en(alloc_rd_en),
      .link_rd_page(alloc_rd_page),
      .link_rd_next(alloc_rd_next),
      .free_valid(free_valid),
      .free_page(free_page),
      .free_pop(free_pop),
      .free_count(free_count)
  );

  mcx_ram_1r1w #(
      .DEPTH(PAGES),
      .WIDTH(PAGE_W)
  ) u_link_alloc (
      .clk  (clk),
      .ren  (alloc_rd_en),
      .raddr(alloc_rd_page),
      .rdata(alloc_rd_next),
      .wen  (link_wr_en),
      .waddr(link_wr_page),
      .wdata(link_wr_next)
  );

  // Chain walkers share the second copy, one read a cycle
  logic [XBAR_OUTPUTS-1:0] walk_req;
  logic [XBAR_OUTPUTS-1:0] walk_grant;
  logic [WalkerWidth-1:0] walk_index;
  page_t walk_page[XBAR_OUTPUTS];
  page_t walk_next;
  logic walk_read_q;
  logic [WalkerWidth-1:0] walk_index_q;
  logic [XBAR_OUTPUTS-1:0] walk_resp_q;
  page_t walk_next_q;

  for (genvar o = 0; o < XBAR_OUTPUTS; o++) begin : g_walk
    assign walk_req[o] = walk[o].rd_valid;
    assign walk_page[o] = walk[o].rd_page;
    assign walk[o].rd_ready = walk_grant[o];
    assign walk[o].rd_resp_valid = walk_resp_q[o];
    assign walk[o].rd_next = walk_next_q;
  end

  mcx_arb_rr #(
      .N(XBAR_OUTPUTS)
  ) u_walk_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(walk_req),
      .advance(1'b1),
      .grant(walk_grant),
      .grant_index(walk_index)
  );

  mcx_ram_1r1w #(
      .DEPTH(PAGES),
      .WIDTH(PAGE_W)
  ) u_link_walk (
      .clk  (clk),
      .ren  (|walk_req),
      .raddr(walk_page[walk_index]),
      .rdata(walk_next),
      .wen  (link_wr_en),
      .waddr(link_wr_page),
      .wdata(link_wr_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_read_q <= 1'b0;
      walk_resp_q <= '0;
    end else begin
      walk_read_q <= |walk_req;
      walk_resp_q <= walk_read_q ? XBAR_OUTPUTS'(1) << walk_index_q : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (|walk_req) begin
      walk_index_q <= walk_index;
    end
    if (walk_read_q) begin
      walk_next_q <= walk_next;
    end
  end

endmodule
