// Finish side of the ESP writer

module mcx_esp_finish
  import mcx_pkg::*;
#(
    localparam int unsigned Slots      = 4,
    localparam int unsigned SlotWidth  = $clog2(Slots),
    localparam int unsigned IndexWidth = PAGE_COUNT_W + 1,
    localparam int unsigned SumWidth   = 32
) (
    input logic clk,
    input logic rst_n,

    // Packet handed over by the run side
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
    output logic            job_done,

    input  logic                 handoff,
    input  logic                 run_bank,
    input  logic                 run_parity,
    input  page_t                tail_page,
    input  logic  [SumWidth-1:0] udp_total,
    output logic                 finish_idle,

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

    // Cells written straight to the queue
    input  logic               direct_push,
    input  page_t              direct_page,
    input  logic               direct_cell_sel,
    input  logic  [CELL_W-1:0] direct_data,
    output logic               write_space,

    // Both finish banks
    input  logic  [          1:0][Slots-1:0]                 bank_valid,
    input  logic  [          1:0][Slots-1:0][    CELL_W-1:0] bank_data,
    input  page_t [          1:0][Slots-1:0]                 bank_page,
    input  logic  [          1:0][Slots-1:0][IndexWidth-1:0] bank_index,
    output logic  [          1:0]                            bank_patch,
    output logic  [          1:0]                            bank_pop,
    output logic  [SlotWidth-1:0]                            pop_slot,

    // Cells of the bank being finished
    output logic [Slots-1:0][    CELL_W-1:0] finish_cells,
    output logic [Slots-1:0][IndexWidth-1:0] finish_index,

    // Packet fields and stage strobes for the patch
    output logic                       patch_gather,
    output logic                       patch_sum,
    output logic                       patch_fold,
    output logic                       finish_hold,
    output dir_e                       finish_dir,
    output mode_e                      finish_mode,
    output l3_e                        finish_inner_l3,
    output pkt_len_t                   finish_in_length,
    output pkt_len_t                   finish_length,
    output pkt_len_t                   finish_body_end,
    output logic     [            7:0] finish_strip,
    output logic     [            7:0] finish_next_header_offset,
    output logic     [            7:0] finish_next_header,
    output logic     [            7:0] finish_ip_len_offset,
    output logic     [            7:0] finish_ip_csum_offset,
    output logic     [            7:0] finish_udp_offset,
    output logic                       finish_udp_csum_v6,
    output logic     [           15:0] finish_csum_seed,
    output logic     [            7:0] finish_trailer_header,
    output logic     [   SumWidth-1:0] finish_udp_sum,
    output logic     [AES_BLOCK_W-1:0] finish_tag,

    mcx_cell_wr_if.source   wr,
    mcx_lane_done_if.source lane_done
);

  localparam int unsigned WRITE_DEPTH = 2;
  localparam int unsigned FINISH_SLOTS = Slots;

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

  finish_state_e finish_state;
  finish_job_t run_job;
  finish_job_t finish_job;
  logic finish_bank;
  logic [SlotWidth-1:0] finish_slot;
  logic finish_icv_ok;
  logic finish_pad_ok;
  logic done_icv_ok;
  logic done_pad_ok;
  logic [7:0] finish_pad_length;
  logic finish_push;
  logic [$clog2(WRITE_DEPTH+FINISH_SLOTS+1)-1:0] finish_outstanding;
  logic [PAGE_COUNT_W:0] cells_written;
  logic [Slots-1:0] finish_valid;
  page_t [Slots-1:0] finish_page;

  // Write queue
  write_entry_t write_in;
  write_entry_t write_out;
  logic write_push;
  logic write_fire;
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(WRITE_DEPTH+1)-1:0] write_count;
  // verilator lint_on UNUSEDSIGNAL

  assign finish_idle = finish_state == FINISH_IDLE;

  // Cells of the bank being finished
  assign finish_valid = bank_valid[finish_bank];
  assign finish_cells = bank_data[finish_bank];
  assign finish_page = bank_page[finish_bank];
  assign finish_index = bank_index[finish_bank];

  // Bank updates from this side
  assign bank_patch = finish_state == FINISH_PATCH ? 2'(1) << finish_bank : '0;
  assign bank_pop = finish_push ? 2'(1) << finish_bank : '0;
  assign pop_slot = finish_slot;

  // Fields for the patch
  assign patch_gather = finish_state == FINISH_GATHER;
  assign patch_sum = finish_state == FINISH_SUM;
  assign patch_fold = finish_state == FINISH_FOLD;
  assign finish_hold = finish_job.hold;
  assign finish_dir = finish_job.dir;
  assign finish_mode = finish_job.mode;
  assign finish_inner_l3 = finish_job.inner_l3;
  assign finish_in_length = finish_job.length;
  assign finish_body_end = finish_job.body_end;
  assign finish_strip = finish_job.strip;
  assign finish_next_header_offset = finish_job.next_header_offset;
  assign finish_next_header = finish_job.next_header;
  assign finish_ip_len_offset = finish_job.ip_len_offset;
  assign finish_ip_csum_offset = finish_job.ip_csum_offset;
  assign finish_udp_offset = finish_job.udp_offset;
  assign finish_udp_csum_v6 = finish_job.udp_csum_v6;
  assign finish_csum_seed = finish_job.csum_seed;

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

  // Write the finish cells whenever the run side does not push
  assign finish_push = finish_state == FINISH_WRITE && finish_valid[finish_slot] &&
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
          if (!finish_valid[finish_slot] || finish_push) begin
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
      finish_udp_sum <= udp_total;
    end
    if (trailer_ready) begin
      finish_tag <= tag_value;
      finish_trailer_header <= trailer_next_header;
      finish_pad_length <= trailer_pad_length;
    end
  end

  // Write queue towards the buffer
  always_comb begin
    write_in = '0;
    if (direct_push) begin
      write_in.page = direct_page;
      write_in.cell_sel = direct_cell_sel;
      write_in.parity = run_parity;
      write_in.data = direct_data;
    end else begin
      write_in.page = finish_page[finish_slot];
      write_in.cell_sel = finish_index[finish_slot][0];
      write_in.from_finish = 1'b1;
      write_in.data = finish_cells[finish_slot];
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

  // Copies of the two verdicts that drive only the result port, so that the
  // lane border leaves from a plain flop output and not from the flops that
  // also feed their own hold. A verdict is written in FINISH_WAIT and read in
  // FINISH_DONE, at least five cycles later, so the copy one cycle behind it
  // always holds the same value when the result is offered.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_icv_ok <= 1'b0;
      done_pad_ok <= 1'b0;
    end else begin
      done_icv_ok <= finish_icv_ok;
      done_pad_ok <= finish_pad_ok;
    end
  end

  // Result to commit
  assign lane_done.done_valid = finish_state == FINISH_DONE && finish_outstanding == '0;
  always_comb begin
    lane_done.done = '0;
    lane_done.done.tag = finish_job.tag;
    lane_done.done.icv_ok = done_icv_ok;
    lane_done.done.pad_ok = done_pad_ok;
    lane_done.done.out_length = finish_length;
    lane_done.done.next_header = finish_job.dir == DIR_OUT ? finish_job.next_header :
        finish_trailer_header;
    lane_done.done.tail = finish_job.tail;
  end
  assign job_done = lane_done.done_valid && lane_done.done_ready;

endmodule
