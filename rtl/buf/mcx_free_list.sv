// Free page list and prefetch

module mcx_free_list
  import mcx_pkg::*;
#(
    parameter int unsigned PAGE_TOTAL = PAGES
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // Chain splice
    input  logic                     splice_accept,
    input  page_t                    splice_head,
    input  page_t                    splice_tail,
    input  logic  [PAGE_COUNT_W-1:0] splice_pages,
    output logic                     link_wr_en,
    output page_t                    link_wr_page,
    output page_t                    link_wr_next,
    // Allocator copy of the link RAM
    output logic                     link_rd_en,
    output page_t                    link_rd_page,
    input  page_t                    link_rd_next,
    // Prefetched free pages
    output logic                     free_valid,
    output page_t                    free_page,
    input  logic                     free_pop,
    output logic  [PAGE_COUNT_W-1:0] free_count
);

  localparam int unsigned PREFETCH = 4;
  localparam int unsigned PrefetchCountWidth = $clog2(PREFETCH + 1);
  localparam logic [PAGE_COUNT_W-1:0] AllPages = PAGE_COUNT_W'(PAGE_TOTAL);

  logic [PAGE_COUNT_W-1:0] fresh_next;
  logic [PAGE_COUNT_W-1:0] list_count;
  logic [PAGE_COUNT_W-1:0] count_after_pop;
  page_t list_head;
  page_t list_tail;
  page_t head_now;
  logic head_from_ram;
  logic fresh_left;
  logic fill;
  logic fill_fresh;
  logic fill_list;
  logic fifo_ready;
  page_t fill_page;
  logic [PrefetchCountWidth-1:0] fifo_count;

  // Pages never used since reset come from a counter, so the link RAM needs no initial walk
  assign fresh_left = fresh_next != AllPages;
  assign head_now = head_from_ram ? link_rd_next : list_head;

  // Refill the prefetch FIFO, fresh pages first
  assign fill = fifo_ready && (fresh_left || list_count != '0);
  assign fill_fresh = fill && fresh_left;
  assign fill_list = fill && !fresh_left;
  assign fill_page = fill_fresh ? page_t'(fresh_next) : head_now;

  // Read the popped page link, which is the next head
  assign link_rd_en = fill_list;
  assign link_rd_page = head_now;

  // Splice onto the tail, or start the list if the pop empties it
  assign count_after_pop = list_count - PAGE_COUNT_W'(fill_list);
  assign link_wr_en = splice_accept && count_after_pop != '0;
  assign link_wr_page = list_tail;
  assign link_wr_next = splice_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_next <= '0;
      list_count <= '0;
      list_head <= '0;
      list_tail <= '0;
      head_from_ram <= 1'b0;
    end else begin
      if (fill_fresh) begin
        fresh_next <= fresh_next + 1'b1;
      end

      if (fill_list) begin
        head_from_ram <= 1'b1;
      end else if (head_from_ram) begin
        list_head <= link_rd_next;
        head_from_ram <= 1'b0;
      end

      if (splice_accept) begin
        list_tail <= splice_tail;
        if (count_after_pop == '0) begin
          list_head <= splice_head;
          head_from_ram <= 1'b0;
        end
      end

      list_count <= count_after_pop + (splice_accept ? splice_pages : '0);
    end
  end

  // Prefetch FIFO
  mcx_fifo #(
      .WIDTH(PAGE_W),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fill),
      .in_ready(fifo_ready),
      .in_data(fill_page),
      .out_valid(free_valid),
      .out_ready(free_pop),
      .out_data(free_page),
      .count(fifo_count)
  );

  assign free_count = (AllPages - fresh_next) + list_count + PAGE_COUNT_W'(fifo_count);

endmodule
