// Lane packet reader

module mcx_esp_reader
  import mcx_pkg::*;
#(
    parameter int unsigned READ_SLOTS = 4,
    localparam int unsigned BlockIndexWidth = PKT_LEN_W - 4
) (
    input logic clk,
    input logic rst_n,

    // Packet at the walk pointer
    input  logic                        job_valid,
    input  page_t                       job_head,
    input  logic     [PAGE_COUNT_W-1:0] job_pages,
    input  pkt_len_t                    job_length,
    output logic                        job_take,

    mcx_link_if.walker link,
    mcx_cell_rd_if.reader rd,

    // Pages in chain order for the write-back
    output logic  write_page_valid,
    input  logic  write_page_ready,
    output page_t write_page,
    output logic  write_page_last,

    // Input blocks in packet order
    output logic                       block_valid,
    input  logic                       block_ready,
    output logic [    AES_BLOCK_W-1:0] block_data,
    output logic [BlockIndexWidth-1:0] block_index,
    output logic                       block_last
);

  localparam int unsigned SLOT_INDEX_W = $clog2(READ_SLOTS);
  localparam int unsigned XBAR_SLOT_W = 3;
  localparam int unsigned BLOCKS_PER_CELL = CELL_BYTES / 16;
  localparam int unsigned CELL_BLOCK_W = $clog2(BLOCKS_PER_CELL);
  localparam int unsigned PAGE_FIFO_DEPTH = 16;
  localparam int unsigned READ_FIFO_DEPTH = 2;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_REQUEST,
    SLOT_WAIT,
    SLOT_FULL
  } slot_state_e;

  typedef struct packed {
    page_t                 page;
    logic                  two_cells;
    logic                  last;
    logic [CELL_BLOCK_W:0] last_blocks;
  } read_entry_t;

  // Walker

  logic walk_active;
  logic walk_have_page;
  logic walk_link_wait;
  page_t walk_page;
  logic [PAGE_COUNT_W-1:0] walk_pages_left;
  pkt_len_t walk_bytes_left;
  logic walk_push;
  logic walk_last_page;
  logic link_resp_valid;
  page_t link_resp_next;
  read_entry_t walk_entry;
  logic read_fifo_ready;
  logic page_fifo_ready;
  logic read_push;

  // FIFO occupancy, unused
  // verilator lint_off UNUSEDSIGNAL
  logic [4:0] page_fifo_count;
  logic [1:0] read_fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  // Cell requests
  logic read_valid;
  logic read_pop;
  read_entry_t read_entry;
  logic read_second;
  logic [SLOT_INDEX_W-1:0] issue_slot;
  logic issue;

  // Slots
  slot_state_e [READ_SLOTS-1:0] slot_state;
  logic [READ_SLOTS-1:0][CELL_W-1:0] slot_data;
  logic [READ_SLOTS-1:0] slot_last;
  logic [READ_SLOTS-1:0][CELL_BLOCK_W:0] slot_blocks;
  page_t [READ_SLOTS-1:0] slot_page;
  logic [READ_SLOTS-1:0] slot_cell;
  logic [READ_SLOTS-1:0][BANKS-1:0] slot_bank;

  // Serializer
  logic [SLOT_INDEX_W-1:0] consume_slot;
  logic [SLOT_INDEX_W-1:0] offer_head;
  logic [CELL_BLOCK_W-1:0] consume_block;
  logic consume_end;
  logic [BlockIndexWidth-1:0] packet_block;

  // Take the link response into lane flops, because the buffer drives it from a register and
  // the lane border has no time left for the walk logic behind it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_resp_valid <= 1'b0;
    end else begin
      link_resp_valid <= link.rd_resp_valid;
    end
  end

  always_ff @(posedge clk) begin
    link_resp_next <= link.rd_next;
  end

  // Walk the chain, one link read in flight
  assign walk_last_page = walk_pages_left == PAGE_COUNT_W'(1);
  assign read_push = walk_push && walk_bytes_left != '0;
  assign walk_push = walk_active && walk_have_page && page_fifo_ready &&
      (walk_bytes_left == '0 || read_fifo_ready);
  assign job_take = !walk_active && job_valid;

  always_comb begin
    pkt_len_t last_bytes;
    walk_entry = '0;
    walk_entry.page = walk_page;
    walk_entry.two_cells = walk_bytes_left > pkt_len_t'(CELL_BYTES);
    walk_entry.last = walk_bytes_left <= pkt_len_t'(PAGE_BYTES);
    last_bytes = walk_entry.two_cells ? walk_bytes_left - pkt_len_t'(CELL_BYTES) : walk_bytes_left;
    walk_entry.last_blocks = (CELL_BLOCK_W + 1)'((last_bytes + pkt_len_t'(15)) >> 4);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active <= 1'b0;
      walk_have_page <= 1'b0;
      walk_link_wait <= 1'b0;
      walk_page <= '0;
      walk_pages_left <= '0;
      walk_bytes_left <= '0;
    end else begin
      if (job_take) begin
        walk_active <= 1'b1;
        walk_have_page <= 1'b1;
        walk_page <= job_head;
        walk_pages_left <= job_pages;
        walk_bytes_left <= job_length;
      end else if (walk_push) begin
        walk_active <= !walk_last_page;
        walk_have_page <= 1'b0;
        walk_pages_left <= walk_pages_left - 1'b1;
        walk_bytes_left <= walk_bytes_left > pkt_len_t'(PAGE_BYTES) ?
            walk_bytes_left - pkt_len_t'(PAGE_BYTES) : '0;
      end
      if (link.rd_valid && link.rd_ready) begin
        walk_link_wait <= 1'b1;
      end
      if (link_resp_valid && walk_link_wait) begin
        walk_link_wait <= 1'b0;
        walk_have_page <= 1'b1;
        walk_page <= link_resp_next;
      end
    end
  end

  assign link.rd_valid = walk_active && !walk_have_page && !walk_link_wait;
  assign link.rd_page  = walk_page;

  mcx_fifo #(
      .WIDTH($bits(page_t) + 1),
      .DEPTH(PAGE_FIFO_DEPTH)
  ) u_page_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (walk_push),
      .in_ready (page_fifo_ready),
      .in_data  ({walk_page, walk_last_page}),
      .out_valid(write_page_valid),
      .out_ready(write_page_ready),
      .out_data ({write_page, write_page_last}),
      .count    (page_fifo_count)
  );

  mcx_fifo #(
      .WIDTH($bits(read_entry_t)),
      .DEPTH(READ_FIFO_DEPTH)
  ) u_read_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_push),
      .in_ready (read_fifo_ready),
      .in_data  (walk_entry),
      .out_valid(read_valid),
      .out_ready(read_pop),
      .out_data (read_entry),
      .count    (read_fifo_count)
  );

  // Issue cells into free slots in order
  assign issue = read_valid && slot_state[issue_slot] == SLOT_FREE;
  assign read_pop = issue && (read_second || !read_entry.two_cells);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_slot  <= '0;
      read_second <= 1'b0;
    end else if (issue) begin
      issue_slot  <= issue_slot + 1'b1;
      read_second <= !read_pop;
    end
  end

  // Slot state: request, wait for data, hold until serialized
  for (genvar s = 0; s < READ_SLOTS; s++) begin : g_slot
    logic serialized;
    assign serialized = consume_end && consume_slot == SLOT_INDEX_W'(s);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_state[s] <= SLOT_FREE;
      end else begin
        unique case (slot_state[s])
          SLOT_FREE: if (issue && issue_slot == SLOT_INDEX_W'(s)) slot_state[s] <= SLOT_REQUEST;
          SLOT_REQUEST: if (rd.req_ack[s]) slot_state[s] <= SLOT_WAIT;
          SLOT_WAIT:
          if (rd.resp_valid && rd.resp_slot == XBAR_SLOT_W'(s)) begin
            slot_state[s] <= SLOT_FULL;
          end
          SLOT_FULL: if (serialized) slot_state[s] <= SLOT_FREE;
          default: slot_state[s] <= SLOT_FREE;
        endcase
      end
    end

    // Hold the bank one-hot while the slot requests
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_bank[s] <= '0;
      end else if (issue && issue_slot == SLOT_INDEX_W'(s)) begin
        slot_bank[s] <= BANKS'(1) << cell_bank(read_entry.page, read_second);
      end else if (rd.req_ack[s]) begin
        slot_bank[s] <= '0;
      end
    end

    always_ff @(posedge clk) begin
      if (issue && issue_slot == SLOT_INDEX_W'(s)) begin
        slot_page[s] <= read_entry.page;
        slot_cell[s] <= read_second;
        slot_last[s] <= read_entry.last && (read_second || !read_entry.two_cells);
        slot_blocks[s] <= (read_entry.last && (read_second || !read_entry.two_cells)) ?
            read_entry.last_blocks : (CELL_BLOCK_W + 1)'(BLOCKS_PER_CELL);
      end
      if (rd.resp_valid && rd.resp_slot == XBAR_SLOT_W'(s)) begin
        slot_data[s] <= rd.resp_data;
      end
    end
  end

  // Offer the slots to the crossbar
  // The head is a copy of the consume slot, kept apart from the serializer select that loads the
  // original. Slots between it and the oldest request are waiting or full and never match, so the
  // crossbar picks the same cell as from the oldest request, without a search here.
  always_comb begin
    rd.req_valid = '0;
    rd.req_page  = '0;
    rd.req_cell  = '0;
    rd.req_bank  = '0;
    rd.req_head  = XBAR_SLOT_W'(offer_head);
    for (int s = 0; s < READ_SLOTS; s++) begin
      rd.req_valid[s] = slot_state[s] == SLOT_REQUEST;
      rd.req_page[s]  = slot_page[s];
      rd.req_cell[s]  = slot_cell[s];
      rd.req_bank[s]  = slot_bank[s];
    end
  end

  // Serialize each cell into blocks
  assign block_valid = slot_state[consume_slot] == SLOT_FULL;
  assign block_data = slot_data[consume_slot][consume_block*AES_BLOCK_W+:AES_BLOCK_W];
  assign block_last = slot_last[consume_slot] &&
      (CELL_BLOCK_W + 1)'(consume_block) + 1'b1 == slot_blocks[consume_slot];
  assign block_index = packet_block;
  assign consume_end = block_valid && block_ready &&
      (CELL_BLOCK_W + 1)'(consume_block) + 1'b1 == slot_blocks[consume_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      consume_slot  <= '0;
      offer_head    <= '0;
      consume_block <= '0;
      packet_block  <= '0;
    end else if (block_valid && block_ready) begin
      consume_block <= consume_end ? '0 : consume_block + 1'b1;
      consume_slot  <= consume_end ? consume_slot + 1'b1 : consume_slot;
      offer_head    <= consume_end ? consume_slot + 1'b1 : consume_slot;
      packet_block  <= block_last ? '0 : packet_block + 1'b1;
    end
  end

endmodule
