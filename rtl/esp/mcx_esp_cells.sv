// Run side of the ESP writer

module mcx_esp_cells
  import mcx_pkg::*;
#(
    localparam int unsigned CountWidth = 5,
    localparam int unsigned IndexWidth = PAGE_COUNT_W + 1,
    localparam int unsigned SumWidth   = 32
) (
    input logic clk,
    input logic rst_n,

    // Packet whose blocks are arriving
    input logic           job_valid,
    input logic           job_hold,
    input dir_e           job_dir,
    input mode_e          job_mode,
    input pkt_len_t       job_body_end,
    input logic     [7:0] job_ip_len_offset,
    input logic     [7:0] job_udp_offset,

    // Output blocks from byte 0 of the frame, up to the ICV
    input  logic                   block_valid,
    output logic                   block_ready,
    input  logic [AES_BLOCK_W-1:0] block_data,
    input  logic [ CountWidth-1:0] block_bytes,
    input  logic                   block_last,

    // Pages in chain order
    input  logic  page_valid,
    output logic  page_ready,
    input  page_t page,
    input  logic  page_last,

    // Handoff of the packet to the finish side
    input  logic                 finish_idle,
    output logic                 handoff,
    output logic                 run_bank,
    output logic                 run_parity,
    output page_t                tail_page,
    output logic  [SumWidth-1:0] udp_total,

    // Cells written straight to the queue
    input  logic               write_space,
    output logic               direct_push,
    output page_t              direct_page,
    output logic               direct_cell_sel,
    output logic  [CELL_W-1:0] cell_data_next,

    // Held and tail cells into the run bank
    output logic  [           1:0] bank_clear,
    output logic  [           1:0] fill_valid,
    output logic  [           1:0] fill_slot,
    output page_t                  fill_page,
    output logic  [IndexWidth-1:0] fill_index,
    output logic  [           1:0] fresh_valid,
    output logic  [           1:0] fresh_slot,
    output logic  [IndexWidth-1:0] fresh_index,
    output logic  [           1:0] page_fix_valid
);

  localparam int unsigned BLOCKS_PER_CELL = CELL_BYTES / 16;
  localparam int unsigned CELL_BLOCK_W = $clog2(BLOCKS_PER_CELL);
  localparam int unsigned SUM_W = SumWidth;
  localparam int unsigned IPV6_ADDR_BYTES = 16;
  localparam int unsigned TAIL_SLOT = 2;

  typedef logic [IndexWidth-1:0] cell_index_t;

  typedef enum logic [1:0] {
    RUN_CELLS,
    RUN_PAGE,
    RUN_DRAIN,
    RUN_HANDOFF
  } run_state_e;

  run_state_e run_state;
  logic [CELL_BLOCK_W-1:0] cell_block;
  cell_index_t cell_index;
  logic [CELL_W-1:0] cell_data;
  logic completing;
  logic cell_complete;
  logic block_fire;
  logic need_page;
  logic to_slot;
  logic [1:0] cell_slot;
  cell_index_t tag_first_cell;
  cell_index_t tag_last_cell;
  logic fresh_cell;
  page_t current_page;
  logic tail_seen;
  pkt_len_t out_position;
  logic [SUM_W-1:0] block_sum;
  logic [SUM_W-1:0] block_sum_q;
  logic [SUM_W-1:0] udp_sum;

  // Outbound, the ICV lands in the cells from the end of the text, which wait for the tag
  assign tag_first_cell = cell_index_t'(job_body_end >> 7);
  assign tag_last_cell = cell_index_t'((job_body_end + pkt_len_t'(ICV_BYTES - 1)) >> 7);

  assign block_fire = block_valid && block_ready;
  assign completing = cell_block == CELL_BLOCK_W'(BLOCKS_PER_CELL - 1) || block_last;
  assign cell_complete = block_fire && completing;
  assign need_page = !cell_index[0];
  assign to_slot = (job_hold && cell_index < cell_index_t'(2)) ||
      (job_dir == DIR_OUT && cell_index == tag_first_cell);
  assign cell_slot = (job_hold && cell_index < cell_index_t'(2)) ? cell_index[1:0] : 2'(TAIL_SLOT);
  assign direct_push = cell_complete && !to_slot;
  assign block_ready = job_valid && run_state == RUN_CELLS &&
      (!completing || ((!need_page || page_valid) && (to_slot || write_space)));

  // A fresh cell follows the text when the ICV runs past its last cell
  assign fresh_cell = job_dir == DIR_OUT && tag_last_cell != cell_index;
  assign fresh_index = cell_index + 1'b1;
  assign fresh_slot = (job_hold && fresh_index < cell_index_t'(2)) ? fresh_index[1:0] :
      (fresh_index == tag_first_cell ? 2'(TAIL_SLOT) : 2'(TAIL_SLOT + 1));

  always_comb begin
    cell_data_next = cell_data;
    cell_data_next[cell_block*AES_BLOCK_W+:AES_BLOCK_W] = block_data;
  end

  // Sum the IPv6 UDP checksum over what follows the UDP header, and in transport mode over
  // the addresses of the packet's own header
  always_comb begin
    pkt_len_t position;
    pkt_len_t address_start;
    logic in_body;
    logic in_addresses;
    block_sum = '0;
    address_start = pkt_len_t'(job_ip_len_offset) + pkt_len_t'(4);
    for (int i = 0; i < AES_BLOCK_W / 16; i++) begin
      position = out_position + pkt_len_t'(2 * i);
      in_body = position >= pkt_len_t'(job_udp_offset) + pkt_len_t'(UDP_HDR_BYTES) &&
          2 * i < int'(block_bytes);
      in_addresses = job_mode == MODE_TRANSPORT && position >= address_start &&
          position < address_start + pkt_len_t'(2 * IPV6_ADDR_BYTES);
      if (in_body || in_addresses) begin
        block_sum += SUM_W'({block_data[16*i+:8], block_data[16*i+8+:8]});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (block_fire) cell_data <= cell_data_next;
  end

  assign handoff = run_state == RUN_HANDOFF && finish_idle;
  assign page_ready = (cell_complete && need_page) ||
      (run_state == RUN_PAGE) || (run_state == RUN_DRAIN && !tail_seen);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_state <= RUN_CELLS;
      cell_block <= '0;
      cell_index <= '0;
      out_position <= '0;
      tail_seen <= 1'b0;
      run_bank <= 1'b0;
      run_parity <= 1'b0;
      current_page <= '0;
      tail_page <= '0;
    end else begin
      unique case (run_state)
        RUN_CELLS: begin
          if (block_fire) begin
            cell_block   <= completing ? '0 : cell_block + 1'b1;
            out_position <= out_position + pkt_len_t'(block_bytes);
          end
          if (cell_complete) begin
            cell_index <= cell_index + 1'b1;
            if (block_last) begin
              run_state <= (fresh_cell && cell_index[0]) ? RUN_PAGE : RUN_DRAIN;
            end
          end
        end
        RUN_PAGE:  if (page_valid) run_state <= RUN_DRAIN;
        RUN_DRAIN: if (tail_seen || (page_valid && page_last)) run_state <= RUN_HANDOFF;
        RUN_HANDOFF: begin
          if (handoff) begin
            run_state <= RUN_CELLS;
            cell_index <= '0;
            out_position <= '0;
            tail_seen <= 1'b0;
            run_bank <= !run_bank;
            run_parity <= !run_parity;
          end
        end
        default:   run_state <= RUN_CELLS;
      endcase
      if (page_valid && page_ready) begin
        tail_seen <= page_last;
        tail_page <= page;
        if (run_state != RUN_PAGE) current_page <= page;
      end
    end
  end

  // Accumulate the UDP sum a cycle behind each block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_sum_q <= '0;
      udp_sum <= '0;
    end else begin
      block_sum_q <= block_fire ? block_sum : '0;
      udp_sum <= handoff ? '0 : udp_sum + block_sum_q;
    end
  end

  // Cells for the run bank, and the other bank emptied at the handoff
  assign bank_clear = handoff ? 2'(1) << !run_bank : '0;
  assign fill_valid = (cell_complete && to_slot) ? 2'(1) << run_bank : '0;
  assign fill_slot = cell_slot;
  assign fill_page = need_page ? page : current_page;
  assign fill_index = cell_index;
  assign fresh_valid = (cell_complete && block_last && fresh_cell) ? 2'(1) << run_bank : '0;
  assign page_fix_valid = (run_state == RUN_PAGE && page_valid) ? 2'(1) << run_bank : '0;

  // Cells written straight to the queue
  assign direct_page = fill_page;
  assign direct_cell_sel = cell_index[0];
  assign udp_total = udp_sum + block_sum_q;

endmodule
