// Context write-back engine
module mcx_cache_wb
  import mcx_pkg::*;
  import mcx_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [AXI_ADDR_W-1:0] ctx_base,

    // Victims from the decision stage
    input  logic  push_valid,
    output logic  push_ready,
    output logic  push_room,
    input  slot_t push_slot,
    input  sa_t   push_sa,
    input  logic  push_deleted,

    // Write-backs not yet answered, and victims not yet read out of their slot
    output logic  [WB_DEPTH-1:0] inflight,
    output sa_t   [WB_DEPTH-1:0] inflight_sa,
    output logic  [WB_DEPTH-1:0] uncaptured,
    output slot_t [WB_DEPTH-1:0] entry_slot,
    output logic                 idle,

    // Crypto array read
    output logic        array_valid,
    input  logic        array_ready,
    output slot_t       array_slot,
    input  logic        array_read_valid,
    input  crypto_ctx_t array_read_data,

    mcx_slot_wb_if.cache fields,
    mcx_mem_wr_if.client mem
);

  typedef enum logic [2:0] {
    CAPTURE_IDLE,
    CAPTURE_READ,
    CAPTURE_WAIT,
    CAPTURE_ADDRESS,
    CAPTURE_DATA
  } capture_state_e;

  capture_state_e state;

  sa_t entry_sa[WB_DEPTH];
  logic entry_deleted[WB_DEPTH];
  logic [WB_W-1:0] head;
  logic [WB_W-1:0] capture;
  logic [WB_W-1:0] tail;
  logic [WB_W:0] count;
  logic [WB_W:0] to_capture;

  logic array_done;
  logic array_have;
  logic seq_sent;
  logic stats_sent;
  logic seq_done;
  logic stats_done;
  crypto_ctx_t ctx_q;
  slot_fields_t fields_q;
  record_t record_q;
  logic [AXI_ADDR_W-1:0] address_q;
  logic [$clog2(CTX_RECORD_BEATS)-1:0] beat;
  logic push;
  logic retire;
  logic captured;

  assign push_ready = count != (WB_W + 1)'(WB_DEPTH);
  assign push_room = count < (WB_W + 1)'(WB_DEPTH - 1);
  assign push = push_valid && push_ready;
  assign retire = mem.done_valid;
  assign idle = count == '0;

  // Entry flags
  always_comb begin
    for (int e = 0; e < WB_DEPTH; e++) begin
      logic [WB_W-1:0] from_head;
      logic [WB_W-1:0] from_capture;
      from_head = WB_W'(e) - head;
      from_capture = WB_W'(e) - capture;
      inflight[e] = (WB_W + 1)'(from_head) < count;
      uncaptured[e] = (WB_W + 1)'(from_capture) < to_capture;
      inflight_sa[e] = entry_sa[e];
    end
  end

  // Victim queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      count <= '0;
      to_capture <= '0;
    end else begin
      if (push) begin
        tail <= tail + 1'b1;
      end
      if (retire) begin
        head <= head + 1'b1;
      end
      count <= count + (WB_W + 1)'(push) - (WB_W + 1)'(retire);
      to_capture <= to_capture + (WB_W + 1)'(push) - (WB_W + 1)'(captured);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_sa[tail] <= push_sa;
      entry_slot[tail] <= push_slot;
      entry_deleted[tail] <= push_deleted;
    end
  end

  // Read the victim out of its slot
  assign array_valid = state == CAPTURE_READ && !array_done;
  assign array_slot = entry_slot[capture];
  assign fields.req_slot = entry_slot[capture];
  assign fields.seq_req_valid = state == CAPTURE_READ && !seq_sent;
  assign fields.stats_req_valid = state == CAPTURE_READ && !stats_sent;
  assign captured = state == CAPTURE_WAIT && seq_done && stats_done && array_have;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CAPTURE_IDLE;
      capture <= '0;
      array_done <= 1'b0;
      array_have <= 1'b0;
      seq_sent <= 1'b0;
      stats_sent <= 1'b0;
      seq_done <= 1'b0;
      stats_done <= 1'b0;
      beat <= '0;
    end else begin
      case (state)
        CAPTURE_IDLE: begin
          if (to_capture != '0) begin
            state <= CAPTURE_READ;
          end
        end
        CAPTURE_READ: begin
          if (array_valid && array_ready) begin
            array_done <= 1'b1;
          end
          if (fields.seq_req_valid && fields.seq_req_ready) begin
            seq_sent <= 1'b1;
          end
          if (fields.stats_req_valid && fields.stats_req_ready) begin
            stats_sent <= 1'b1;
          end
          if ((array_done || array_ready) && (seq_sent || fields.seq_req_ready) &&
              (stats_sent || fields.stats_req_ready)) begin
            state <= CAPTURE_WAIT;
          end
        end
        CAPTURE_WAIT: begin
          if (captured) begin
            state <= CAPTURE_ADDRESS;
          end
        end
        CAPTURE_ADDRESS: begin
          if (mem.req_ready) begin
            state <= CAPTURE_DATA;
            beat  <= '0;
          end
        end
        CAPTURE_DATA: begin
          if (mem.data_ready) begin
            beat <= beat + 1'b1;
            if (beat == '1) begin
              state <= CAPTURE_IDLE;
              capture <= capture + 1'b1;
              array_done <= 1'b0;
              array_have <= 1'b0;
              seq_sent <= 1'b0;
              stats_sent <= 1'b0;
              seq_done <= 1'b0;
              stats_done <= 1'b0;
            end
          end
        end
        default: state <= CAPTURE_IDLE;
      endcase
      if (array_read_valid) begin
        array_have <= 1'b1;
      end
      if (fields.seq_resp_valid) begin
        seq_done <= 1'b1;
      end
      if (fields.stats_resp_valid) begin
        stats_done <= 1'b1;
      end
    end
  end

  // Gather the fields
  always_ff @(posedge clk) begin
    if (array_read_valid) begin
      ctx_q <= array_read_data;
      fields_q.limits <= array_read_data.limits;
      fields_q.tenant <= array_read_data.cfg.tenant;
    end
    if (fields.seq_resp_valid) begin
      fields_q.seq <= fields.seq;
      fields_q.window <= fields.window;
    end
    if (fields.stats_resp_valid) begin
      fields_q.life  <= fields.life;
      fields_q.stats <= fields.stats;
    end
    if (captured) begin
      record_q  <= encode_record(ctx_q, fields_q, !entry_deleted[capture], entry_deleted[capture]);
      address_q <= ctx_base + (AXI_ADDR_W'(entry_sa[capture]) << $clog2(CTX_RECORD_BYTES));
    end
  end

  // Burst to host memory
  assign mem.req_valid = rst_n && state == CAPTURE_ADDRESS;
  assign mem.req_addr = address_q;
  assign mem.req_beats = AXI_LEN_W'(CTX_RECORD_BEATS);
  assign mem.data_valid = rst_n && state == CAPTURE_DATA;
  assign mem.data = record_q[AXI_DATA_W*beat+:AXI_DATA_W];
  assign mem.data_strb = '1;
  assign mem.data_last = beat == '1;

endmodule
