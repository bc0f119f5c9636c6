// Output cell writer and finisher

module mcx_esp_writer
  import mcx_pkg::*;
#(
    localparam int unsigned CountWidth = 5
) (
    input logic clk,
    input logic rst_n,

    // Packet whose blocks are arriving
    input  logic            job_valid,
    input  tag_t            job_tag,
    input  logic            job_hold,
    input  dir_e            job_dir,
    input  mode_e           job_mode,
    input  l3_e             job_inner_l3,
    input  pkt_len_t        job_length,
    input  logic     [ 7:0] job_strip,
    input  pkt_len_t        job_body_end,
    input  logic     [ 7:0] job_next_header_offset,
    input  logic     [ 7:0] job_next_header,
    input  logic     [ 7:0] job_ip_len_offset,
    input  logic     [ 7:0] job_ip_csum_offset,
    input  logic     [ 7:0] job_udp_offset,
    input  logic            job_udp_csum_v6,
    input  logic     [15:0] job_csum_seed,
    output logic            run_done,
    output logic            job_done,

    // Output blocks from byte 0 of the frame, up to the ICV
    input  logic                   block_valid,
    output logic                   block_ready,
    input  logic [AES_BLOCK_W-1:0] block_data,
    input  logic [ CountWidth-1:0] block_bytes,
    input  logic                   block_last,

    // Trailer checks, tags and received ICVs, one of each per packet in order
    input  logic                   trailer_valid,
    output logic                   trailer_ready,
    input  logic                   trailer_pad_ok,
    input  logic [            7:0] trailer_next_header,
    input  logic [            7:0] trailer_pad_length,
    input  logic                   tag_valid,
    output logic                   tag_ready,
    input  logic [AES_BLOCK_W-1:0] tag_value,
    input  logic                   icv_valid,
    output logic                   icv_ready,
    input  logic [AES_BLOCK_W-1:0] icv,

    // Pages in chain order
    input  logic  page_valid,
    output logic  page_ready,
    input  page_t page,
    input  logic  page_last,

    mcx_cell_wr_if.source   wr,
    mcx_lane_done_if.source lane_done
);

  localparam int unsigned BLOCKS_PER_CELL = CELL_BYTES / 16;
  localparam int unsigned CELL_BLOCK_W = $clog2(BLOCKS_PER_CELL);
  localparam int unsigned CELL_INDEX_W = PAGE_COUNT_W + 1;
  localparam int unsigned HELD_BYTES = PAGE_BYTES;
  localparam int unsigned SUM_W = 32;
  localparam int unsigned WRITE_DEPTH = 2;
  localparam int unsigned IPV6_ADDR_BYTES = 16;
  localparam int unsigned FINISH_SLOTS = 4;
  localparam int unsigned TAIL_SLOT = 2;

  typedef logic [CELL_INDEX_W-1:0] cell_index_t;

  typedef enum logic [1:0] {
    RUN_CELLS,
    RUN_PAGE,
    RUN_DRAIN,
    RUN_HANDOFF
  } run_state_e;

  typedef enum logic [2:0] {
    FINISH_IDLE,
    FINISH_WAIT,
    FINISH_GATHER,
    FINISH_SUM,
    FINISH_FOLD,
    FINISH_PATCH,
    FINISH_WRITE,
    FINISH_DONE
  } finish_state_e;

  typedef struct packed {
    tag_t        tag;
    logic        hold;
    dir_e        dir;
    mode_e       mode;
    l3_e         inner_l3;
    pkt_len_t    length;
    logic [7:0]  strip;
    pkt_len_t    body_end;
    logic [7:0]  next_header_offset;
    logic [7:0]  next_header;
    logic [7:0]  ip_len_offset;
    logic [7:0]  ip_csum_offset;
    logic [7:0]  udp_offset;
    logic        udp_csum_v6;
    logic [15:0] csum_seed;
    page_t       tail;
  } finish_job_t;

  typedef struct packed {
    page_t             page;
    logic              cell_sel;
    logic              from_finish;
    logic              parity;
    logic [CELL_W-1:0] data;
  } write_entry_t;

  // Run side
  run_state_e run_state;
  logic [CELL_BLOCK_W-1:0] cell_block;
  cell_index_t cell_index;
  logic [CELL_W-1:0] cell_data;
  logic [CELL_W-1:0] cell_data_next;
  logic completing;
  logic cell_complete;
  logic block_fire;
  logic need_page;
  logic to_slot;
  logic [1:0] cell_slot;
  logic direct_push;
  cell_index_t tag_first_cell;
  cell_index_t tag_last_cell;
  logic fresh_cell;
  cell_index_t fresh_index;
  logic [1:0] fresh_slot;
  page_t current_page;
  page_t tail_page;
  logic tail_seen;
  pkt_len_t out_position;
  logic [SUM_W-1:0] block_sum;
  logic [SUM_W-1:0] block_sum_q;
  logic [SUM_W-1:0] udp_sum;
  logic run_bank;
  logic run_parity;
  logic handoff;

  // Finish buffers, one bank filled while the other finishes
  logic [1:0][FINISH_SLOTS-1:0][CELL_W-1:0] slot_data;
  logic [1:0][FINISH_SLOTS-1:0] slot_valid;
  page_t [1:0][FINISH_SLOTS-1:0] slot_page;
  cell_index_t [1:0][FINISH_SLOTS-1:0] slot_index;

  // Finish side
  finish_state_e finish_state;
  finish_job_t run_job;
  finish_job_t finish_job;
  logic finish_bank;
  logic [1:0] finish_slot;
  logic [SUM_W-1:0] finish_udp_sum;
  logic [AES_BLOCK_W-1:0] finish_tag;
  logic finish_icv_ok;
  logic finish_pad_ok;
  logic [7:0] finish_trailer_header;
  logic [7:0] finish_pad_length;
  pkt_len_t finish_length;
  logic [7:0] protocol;
  logic [15:0] old_length;
  logic [15:0] new_length;
  logic [15:0] old_word;
  logic [15:0] old_checksum;
  logic [SUM_W-1:0] ip_total;
  logic [SUM_W-1:0] udp_total;
  logic [15:0] ip_checksum;
  logic [15:0] udp_checksum;
  logic [HELD_BYTES*8-1:0] held_page;
  logic finish_push;
  logic [$clog2(WRITE_DEPTH+FINISH_SLOTS+1)-1:0] finish_outstanding;
  logic [PAGE_COUNT_W:0] cells_written;

  // Write queue
  write_entry_t write_in;
  write_entry_t write_out;
  logic write_push;
  logic write_space;
  logic write_fire;
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(WRITE_DEPTH+1)-1:0] write_count;
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [15:0] fold(input logic [SUM_W-1:0] value);
    logic [16:0] once;
    once = {1'b0, value[15:0]} + 17'(value[SUM_W-1:16]);
    return once[15:0] + 16'(once[16]);
  endfunction

  // The held page is 256 bytes and every patched field lies inside it
  function automatic logic [15:0] held_word(input logic [HELD_BYTES*8-1:0] bytes,
                                            input logic [7:0] offset);
    logic [7:0] second;
    second = offset + 8'd1;
    return {bytes[8*offset+:8], bytes[8*second+:8]};
  endfunction

  function automatic logic [HELD_BYTES*8-1:0] put_word(
      input logic [HELD_BYTES*8-1:0] bytes, input logic [7:0] offset, input logic [15:0] value);
    logic [HELD_BYTES*8-1:0] result;
    logic [7:0] second;
    second = offset + 8'd1;
    result = bytes;
    result[8*offset+:8] = value[15:8];
    result[8*second+:8] = value[7:0];
    return result;
  endfunction

  // Run side: cells from blocks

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

  assign handoff = run_state == RUN_HANDOFF && finish_state == FINISH_IDLE;
  assign run_done = handoff;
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

  // Fill the finish bank with held and tail cells
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else begin
      if (handoff) slot_valid[!run_bank] <= '0;
      if (cell_complete && to_slot) begin
        slot_valid[run_bank][cell_slot] <= 1'b1;
        slot_data[run_bank][cell_slot]  <= cell_data_next;
        slot_page[run_bank][cell_slot]  <= need_page ? page : current_page;
        slot_index[run_bank][cell_slot] <= cell_index;
      end
      if (cell_complete && block_last && fresh_cell) begin
        slot_valid[run_bank][fresh_slot] <= 1'b1;
        slot_data[run_bank][fresh_slot]  <= '0;
        slot_page[run_bank][fresh_slot]  <= need_page ? page : current_page;
        slot_index[run_bank][fresh_slot] <= fresh_index;
      end
      if (run_state == RUN_PAGE && page_valid) begin
        slot_page[run_bank][fresh_slot] <= page;
      end
      if (finish_state == FINISH_PATCH) begin
        slot_data[finish_bank] <= patch_bank(slot_data[finish_bank]);
      end
      if (finish_push) slot_valid[finish_bank][finish_slot] <= 1'b0;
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

  // Finish side: wait for the trailer and tag, patch, write the held cells, report

  always_comb begin
    run_job = '0;
    run_job.tag = job_tag;
    run_job.hold = job_hold;
    run_job.dir = job_dir;
    run_job.mode = job_mode;
    run_job.inner_l3 = job_inner_l3;
    run_job.length = job_length;
    run_job.strip = job_strip;
    run_job.body_end = job_body_end;
    run_job.next_header_offset = job_next_header_offset;
    run_job.next_header = job_next_header;
    run_job.ip_len_offset = job_ip_len_offset;
    run_job.ip_csum_offset = job_ip_csum_offset;
    run_job.udp_offset = job_udp_offset;
    run_job.udp_csum_v6 = job_udp_csum_v6;
    run_job.csum_seed = job_csum_seed;
    run_job.tail = tail_page;
  end

  assign trailer_ready = finish_state == FINISH_WAIT && trailer_valid && tag_valid && icv_valid;
  assign tag_ready = trailer_ready;
  assign icv_ready = trailer_ready;
  assign finish_length = finish_job.dir == DIR_OUT ?
      finish_job.body_end + pkt_len_t'(ICV_BYTES) :
      finish_job.body_end - pkt_len_t'(ESP_TRAILER_BYTES) - pkt_len_t'(finish_pad_length);
  assign held_page = {slot_data[finish_bank][1], slot_data[finish_bank][0]};

  // Write the finish cells whenever the run side does not push
  assign finish_push = finish_state == FINISH_WRITE && slot_valid[finish_bank][finish_slot] &&
      !direct_push && write_space;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_state  <= FINISH_IDLE;
      finish_bank   <= 1'b0;
      finish_slot   <= '0;
      finish_icv_ok <= 1'b0;
      finish_pad_ok <= 1'b0;
    end else begin
      unique case (finish_state)
        FINISH_IDLE: begin
          if (handoff) begin
            finish_state <= FINISH_WAIT;
            finish_bank  <= run_bank;
          end
        end
        FINISH_WAIT: begin
          if (trailer_ready) begin
            finish_icv_ok <= finish_job.dir == DIR_OUT || tag_value == icv;
            finish_pad_ok <= finish_job.dir == DIR_OUT || trailer_pad_ok;
            finish_state  <= FINISH_GATHER;
          end
        end
        FINISH_GATHER: finish_state <= FINISH_SUM;
        FINISH_SUM: finish_state <= FINISH_FOLD;
        FINISH_FOLD: finish_state <= FINISH_PATCH;
        FINISH_PATCH: begin
          finish_state <= FINISH_WRITE;
          finish_slot  <= '0;
        end
        FINISH_WRITE: begin
          if (!slot_valid[finish_bank][finish_slot] || finish_push) begin
            finish_slot <= finish_slot + 1'b1;
            if (finish_slot == 2'(FINISH_SLOTS - 1)) finish_state <= FINISH_DONE;
          end
        end
        FINISH_DONE: if (job_done) finish_state <= FINISH_IDLE;
        default: finish_state <= FINISH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (handoff) begin
      finish_job <= run_job;
      finish_udp_sum <= udp_sum + block_sum_q;
    end
    if (trailer_ready) begin
      finish_tag <= tag_value;
      finish_trailer_header <= trailer_next_header;
      finish_pad_length <= trailer_pad_length;
    end
  end

  // Patch stages: gather the old fields, add, fold, then write the bytes
  always_ff @(posedge clk) begin
    logic [SUM_W-1:0] tag_sum;
    if (finish_state == FINISH_GATHER) begin
      protocol <= finish_job.dir == DIR_OUT ? finish_job.next_header : finish_trailer_header;
      old_length <= held_word(held_page, finish_job.ip_len_offset);
      new_length <= held_word(
          held_page, finish_job.ip_len_offset
      ) + 16'(finish_length) - 16'(finish_job.length);
      old_word <= held_word(held_page, finish_job.next_header_offset - 8'd1);
      old_checksum <= held_word(held_page, finish_job.ip_csum_offset);
    end
    if (finish_state == FINISH_SUM) begin
      // Incremental update of the IPv4 header checksum for the length and protocol words
      ip_total <= SUM_W'(16'(~old_checksum)) + SUM_W'(16'(~old_length)) + SUM_W'(new_length) +
          SUM_W'(16'(~old_word)) + SUM_W'({old_word[15:8], protocol});
      tag_sum = '0;
      for (int i = 0; i < ICV_BYTES / 2; i++) begin
        tag_sum += SUM_W'({finish_tag[16*i+:8], finish_tag[16*i+8+:8]});
      end
      udp_total <= finish_udp_sum + SUM_W'(finish_job.csum_seed) + tag_sum;
    end
    if (finish_state == FINISH_FOLD) begin
      ip_checksum  <= ~fold(ip_total);
      udp_checksum <= ~fold(udp_total);
    end
  end

  function automatic logic [FINISH_SLOTS-1:0][CELL_W-1:0] patch_bank(
      input logic [FINISH_SLOTS-1:0][CELL_W-1:0] cells);
    logic [FINISH_SLOTS-1:0][CELL_W-1:0] result;
    logic [HELD_BYTES*8-1:0] held;
    logic [15:0] udp_value;
    result = cells;

    // Header fields of the first page
    held   = {cells[1], cells[0]};
    if (finish_job.mode == MODE_TRANSPORT) begin
      held[8*finish_job.next_header_offset+:8] = protocol;
      held = put_word(held, finish_job.ip_len_offset, new_length);
      if (finish_job.inner_l3 == L3_IPV4) begin
        held = put_word(held, finish_job.ip_csum_offset, ip_checksum);
      end
    end else if (finish_job.dir == DIR_IN) begin
      held = put_word(held, finish_job.strip, protocol == 8'd41 ? 16'h86dd : 16'h0800);
    end
    if (finish_job.udp_csum_v6) begin
      // A computed zero is sent as all ones
      udp_value = udp_checksum == '0 ? '1 : udp_checksum;
      held = put_word(held, finish_job.udp_offset + 8'd6, udp_value);
    end
    if (finish_job.hold) begin
      result[0] = held[CELL_W-1:0];
      result[1] = held[CELL_W+:CELL_W];
    end

    // ICV bytes into whichever cells hold the end of the frame
    if (finish_job.dir == DIR_OUT) begin
      for (int s = 0; s < FINISH_SLOTS; s++) begin
        logic [PKT_LEN_W+1:0] start;
        start = (PKT_LEN_W + 2)'(finish_job.body_end) -
            (PKT_LEN_W + 2)'({slot_index[finish_bank][s], 7'b0});
        for (int j = 0; j < CELL_BYTES; j++) begin
          logic [PKT_LEN_W+1:0] offset;
          offset = (PKT_LEN_W + 2)'(j) - start;
          if (offset < (PKT_LEN_W + 2)'(ICV_BYTES)) begin
            result[s][8*j+:8] = finish_tag[8*offset[3:0]+:8];
          end
        end
      end
    end
    return result;
  endfunction

  // Write queue towards the buffer
  always_comb begin
    write_in = '0;
    if (direct_push) begin
      write_in.page = need_page ? page : current_page;
      write_in.cell_sel = cell_index[0];
      write_in.parity = run_parity;
      write_in.data = cell_data_next;
    end else begin
      write_in.page = slot_page[finish_bank][finish_slot];
      write_in.cell_sel = slot_index[finish_bank][finish_slot][0];
      write_in.from_finish = 1'b1;
      write_in.data = slot_data[finish_bank][finish_slot];
    end
  end

  assign write_push = direct_push || finish_push;

  mcx_fifo #(
      .WIDTH($bits(write_entry_t)),
      .DEPTH(WRITE_DEPTH)
  ) u_write_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_push),
      .in_ready (write_space),
      .in_data  (write_in),
      .out_valid(wr.valid),
      .out_ready(wr.ready),
      .out_data (write_out),
      .count    (write_count)
  );

  assign wr.page = write_out.page;
  assign wr.cell_sel = write_out.cell_sel;
  assign wr.data = write_out.data;
  assign write_fire = wr.valid && wr.ready;

  // Finish cells still queued, so the result follows the last write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_outstanding <= '0;
    end else begin
      finish_outstanding <= finish_outstanding + $bits(finish_outstanding)'(finish_push) -
          $bits(finish_outstanding)'(write_fire && write_out.from_finish);
    end
  end

  // Cells of the arriving packet written in order, for cut-through; a held first page is last
  always_ff @(posedge clk) begin
    if (!rst_n || handoff) begin
      cells_written <= '0;
    end else if (write_fire && !write_out.from_finish && write_out.parity == run_parity) begin
      cells_written <= cells_written + 1'b1;
    end
  end

  assign lane_done.progress_valid = job_valid;
  assign lane_done.progress_tag = job_tag;
  assign lane_done.progress_cells = job_hold ? '0 : cells_written;

  // Result to commit
  assign lane_done.done_valid = finish_state == FINISH_DONE && finish_outstanding == '0;
  always_comb begin
    lane_done.done = '0;
    lane_done.done.tag = finish_job.tag;
    lane_done.done.icv_ok = finish_icv_ok;
    lane_done.done.pad_ok = finish_pad_ok;
    lane_done.done.out_length = finish_length;
    lane_done.done.next_header = finish_job.dir == DIR_OUT ? finish_job.next_header :
        finish_trailer_header;
    lane_done.done.tail = finish_job.tail;
  end
  assign job_done = lane_done.done_valid && lane_done.done_ready;

endmodule
