// Bank phase and page ownership checker

module mcx_buf_pages_chk
  import mcx_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     cycle_odd,
    input logic  [       BANKS-1:0] wr_en,
    input logic  [       BANKS-1:0] rd_en,
    input logic                     free_pop,
    input page_t                    free_page,
    input logic                     splice_accept,
    input page_t                    splice_head,
    input page_t                    splice_tail,
    input logic  [PAGE_COUNT_W-1:0] splice_pages,
    input logic                     link_wr_en,
    input page_t                    link_wr_page,
    input page_t                    link_wr_next
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic [PAGES-1:0] allocated;
  page_t links[PAGES];

  // One access per bank, each in its own phase
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(wr_en[b] && rd_en[b]))
    else $error("bank %0d read and written in one cycle", b);

    a_read_phase :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rd_en[b] |-> bank_read_phase(
        BANK_W'(b), cycle_odd
    ))
    else $error("bank %0d read in its write phase", b);

    a_write_phase :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wr_en[b] |-> !bank_read_phase(
        BANK_W'(b), cycle_odd
    ))
    else $error("bank %0d written in its read phase", b);
  end

  // A page is handed out only while free, and a released chain is exactly its pages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated <= '0;
    end else if (reset_seen) begin
      logic [PAGES-1:0] next;
      page_t page;
      next = allocated;
      if (splice_accept) begin
        page = splice_head;
        for (int i = 0; i < int'(splice_pages); i++) begin
          if (!next[page]) begin
            $error("released page %0d is not allocated", page);
          end
          next[page] = 1'b0;
          if (i == int'(splice_pages) - 1) begin
            if (page != splice_tail) begin
              $error("chain from %0d ends at %0d, not at tail %0d", splice_head, page, splice_tail);
            end
          end else begin
            page = links[page];
          end
        end
      end
      if (free_pop) begin
        if (next[free_page]) begin
          $error("page %0d allocated twice", free_page);
        end
        next[free_page] = 1'b1;
      end
      allocated <= next;
    end
  end

  always_ff @(posedge clk) begin
    if (link_wr_en) begin
      links[link_wr_page] <= link_wr_next;
    end
  end

  a_splice_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) splice_accept |-> splice_pages != '0)
  else $error("empty chain released");

endmodule
