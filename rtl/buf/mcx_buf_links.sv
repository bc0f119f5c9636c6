// Page links, free list and chain walks of the packet buffer

module mcx_buf_links
  import mcx_pkg::*;
#(
    parameter int unsigned INGRESS = 2
) (
    input logic clk,
    input logic rst_n,

    // Chain links from the ingress writers
    input  logic  [INGRESS-1:0] chain_valid,
    output logic  [INGRESS-1:0] chain_ready,
    input  page_t               chain_page [INGRESS],
    input  page_t               chain_next [INGRESS],

    // Chain release
    input  logic                     splice_valid,
    output logic                     splice_ready,
    output logic                     splice_accept,
    input  page_t                    splice_head,
    input  page_t                    splice_tail,
    input  logic  [PAGE_COUNT_W-1:0] splice_pages,

    // Free pages for admission
    output logic                     free_valid,
    output page_t                    free_page,
    input  logic                     free_pop,
    output logic  [PAGE_COUNT_W-1:0] free_count,

    // Link writes into both copies
    output logic  link_wr_en,
    output page_t link_wr_page,
    output page_t link_wr_next,

    // Chain walks of the read outputs
    input  logic  [XBAR_OUTPUTS-1:0] walk_req,
    output logic  [XBAR_OUTPUTS-1:0] walk_grant,
    input  page_t                    walk_page      [XBAR_OUTPUTS],
    output logic  [XBAR_OUTPUTS-1:0] walk_resp_valid,
    output page_t                    walk_resp_next
);

  localparam int unsigned LINK_WRITERS = INGRESS + 1;
  localparam int unsigned SPLICE = INGRESS;
  localparam int unsigned WalkerWidth = $clog2(XBAR_OUTPUTS);
  localparam int unsigned LinkWriterWidth = $clog2(LINK_WRITERS);
  localparam int unsigned LinkSlots = 2 ** LinkWriterWidth;

  // Link writes: chain links from the ingress writers and free-list splices
  logic [LINK_WRITERS-1:0] link_req;
  logic [LINK_WRITERS-1:0] link_grant;
  logic [LinkWriterWidth-1:0] link_index;
  page_t link_wr_page_in[LinkSlots];
  page_t link_wr_next_in[LinkSlots];
  logic splice_write;
  page_t splice_page;
  page_t splice_next;

  for (genvar w = 0; w < INGRESS; w++) begin : g_chain
    assign link_req[w] = chain_valid[w];
    assign link_wr_page_in[w] = chain_page[w];
    assign link_wr_next_in[w] = chain_next[w];
  end

  assign chain_ready = link_grant[INGRESS-1:0];
  assign link_req[SPLICE] = splice_valid;
  assign link_wr_page_in[SPLICE] = splice_page;
  assign link_wr_next_in[SPLICE] = splice_next;
  assign splice_ready = link_grant[SPLICE];
  assign splice_accept = splice_valid && splice_ready;

  // Pad the select to a power of two, so every grant index reads a defined entry
  for (genvar w = LINK_WRITERS; w < LinkSlots; w++) begin : g_link_pad
    assign link_wr_page_in[w] = '0;
    assign link_wr_next_in[w] = '0;
  end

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
  logic [WalkerWidth-1:0] walk_index;
  page_t walk_next;
  logic walk_read_q;
  logic [WalkerWidth-1:0] walk_index_q;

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
      walk_resp_valid <= '0;
    end else begin
      walk_read_q <= |walk_req;
      walk_resp_valid <= walk_read_q ? XBAR_OUTPUTS'(1) << walk_index_q : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (|walk_req) begin
      walk_index_q <= walk_index;
    end
    if (walk_read_q) begin
      walk_resp_next <= walk_next;
    end
  end

endmodule
