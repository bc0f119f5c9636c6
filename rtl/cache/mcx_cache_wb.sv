// Context write-back engine
module mcx_cache_wb
  import mcx_pkg::*;
  import mcx_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [AXI_ADDR_W-1:0] ctx_base,

    // Victims from the decision stage
    input  logic    push_valid,
    output logic    push_ready,
    output logic    room_miss,
    output logic    room_other,
    output logic    room_command,
    input  slot_t   push_slot,
    input  sa_t     push_sa,
    input  tenant_t push_tenant,
    input  logic    push_deleted,
    input  logic    push_command,

    // Write-backs not yet freed, and victims not yet read out of their slot
    output logic  [WB_DEPTH-1:0] inflight,
    output sa_t   [WB_DEPTH-1:0] inflight_sa,
    output logic  [WB_DEPTH-1:0] uncaptured,
    output slot_t [WB_DEPTH-1:0] entry_slot,
    output logic                 idle,
    output logic                 free,
    output logic  [    WB_W-1:0] free_index,
    output logic                 free_error,

    // Blocked SA updates: set by a failed write-back, cleared by a delete written OKAY
    output logic block_valid,
    output sa_t  block_sa,
    output logic block_set,
    input  logic block_room,

    // Error responses
    output logic    error_valid,
    input  logic    error_ready,
    output sa_t     error_sa,
    output tenant_t error_tenant,
    output logic    command_error,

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

  sa_t [WB_DEPTH-1:0] entry_sa;
  tenant_t entry_tenant[WB_DEPTH];
  logic entry_deleted[WB_DEPTH];
  logic [WB_DEPTH-1:0] entry_command;
  logic [WB_DEPTH-1:0] entry_error;
  logic [WB_W-1:0] head;
  logic [WB_W-1:0] capture;
  logic [WB_W-1:0] tail;
  logic [WB_W:0] count;
  logic [WB_W:0] answered;
  logic [WB_W:0] command_count;
  logic [WB_W-1:0] answer_index;
  logic answer;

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
  logic captured;

  // A new miss leaves the last entries to retries, commands and releases, which are let into
  // the pipeline only with room for themselves and the item ahead of them
  assign push_ready = count != (WB_W + 1)'(WB_DEPTH);
  assign room_miss = count < (WB_W + 1)'(WB_DEPTH - WB_RESERVE);
  assign room_other = count < (WB_W + 1)'(WB_DEPTH - 2);

  // A flush or drain step takes entries only as a new miss may, and a few at a time, so it cannot
  // keep every other tenant's dirty misses parked while it writes a whole tenant back
  assign room_command = room_miss && command_count < (WB_W + 1)'(WB_COMMAND_MAX);
  assign push = push_valid && push_ready;
  assign idle = count == '0;

  // Free an answered entry in order, an erroneous one once its event is taken, and one that
  // changes a blocked bit once the blocked store has room
  assign answer = mem.done_valid;
  assign answer_index = head + WB_W'(answered);
  assign error_valid = answered != '0 && entry_error[head] && block_room;
  assign error_sa = entry_sa[head];
  assign error_tenant = entry_tenant[head];
  assign free = answered != '0 && (!entry_error[head] || error_ready) &&
      (block_room || !(entry_error[head] || entry_deleted[head]));
  assign free_index = head;
  assign free_error = free && entry_error[head];
  assign command_error = free && entry_error[head] && entry_command[head];

  assign block_valid = free && (entry_error[head] || entry_deleted[head]);
  assign block_sa = entry_sa[head];
  assign block_set = entry_error[head];

  assign inflight_sa = entry_sa;

  // Victim queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
      count <= '0;
      answered <= '0;
      command_count <= '0;
      inflight <= '0;
      uncaptured <= '0;
    end else begin
      if (push) begin
        tail <= tail + 1'b1;
      end
      if (free) begin
        head <= head + 1'b1;
      end
      count <= count + (WB_W + 1)'(push) - (WB_W + 1)'(free);
      answered <= answered + (WB_W + 1)'(answer) - (WB_W + 1)'(free);
      command_count <= command_count + (WB_W + 1)'(push && push_command) -
          (WB_W + 1)'(free && entry_command[head]);
      for (int e = 0; e < WB_DEPTH; e++) begin
        if (push && tail == WB_W'(e)) begin
          inflight[e]   <= 1'b1;
          uncaptured[e] <= 1'b1;
        end else begin
          if (free && head == WB_W'(e)) begin
            inflight[e] <= 1'b0;
          end
          if (captured && capture == WB_W'(e)) begin
            uncaptured[e] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_sa[tail] <= push_sa;
      entry_tenant[tail] <= push_tenant;
      entry_slot[tail] <= push_slot;
      entry_deleted[tail] <= push_deleted;
      entry_command[tail] <= push_command;
    end
    if (answer) begin
      entry_error[answer_index] <= mem.done_error;
    end
  end

  // Read the victim out of its slot
  assign array_valid = state == CAPTURE_READ && !array_done;
  assign array_slot = entry_slot[capture];
  assign fields.req_slot = entry_slot[capture];
  // Ask for the statistics only once the sequencing unit has answered, because its answer waits
  // for a renewal in flight, and an error response of that renewal expires the SA in the
  // statistics unit
  assign fields.seq_req_valid = state == CAPTURE_READ && !seq_sent;
  assign fields.stats_req_valid = state == CAPTURE_WAIT && seq_done && !stats_sent;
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
          if (uncaptured[capture]) begin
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
          if ((array_done || array_ready) && (seq_sent || fields.seq_req_ready)) begin
            state <= CAPTURE_WAIT;
          end
        end
        CAPTURE_WAIT: begin
          if (fields.stats_req_valid && fields.stats_req_ready) begin
            stats_sent <= 1'b1;
          end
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
      fields_q.lease_expired <= fields.lease_expired;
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
