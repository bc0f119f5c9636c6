// Completion ring writer

module mcx_cmd_cpl
  import mcx_pkg::*;
#(
    localparam int unsigned RingIndexWidth = 17,
    localparam int unsigned RecordWidth = 8 * CPL_RECORD_BYTES
) (
    input logic clk,
    input logic rst_n,

    // Ring settings
    input  logic [    AXI_ADDR_W-1:0] ring_base,
    input  logic [               4:0] ring_size_log2,
    input  logic [RingIndexWidth-1:0] consumer,
    output logic [RingIndexWidth-1:0] producer,
    output logic                      room,
    output logic                      busy,

    // Completions in command order
    input  logic                   record_valid,
    output logic                   record_ready,
    input  logic [RecordWidth-1:0] record,

    // Host memory
    mcx_mem_wr_if.client mem
);

  localparam int unsigned Beats = CPL_RECORD_BYTES / BEAT_BYTES;
  localparam int unsigned BeatWidth = $clog2(Beats);
  localparam int unsigned RecordShift = $clog2(CPL_RECORD_BYTES);

  typedef logic [RingIndexWidth-1:0] index_t;

  typedef enum logic [1:0] {
    CPL_IDLE,
    CPL_WRITE,
    CPL_WAIT
  } cpl_state_e;

  cpl_state_e state;
  index_t slot_mask;
  index_t wrap_mask;
  index_t used;
  logic [RecordWidth-1:0] record_q;
  logic [BeatWidth-1:0] beat;
  logic request_open;
  logic data_open;

  // Room counts the completion being written
  assign slot_mask = index_t'((RingIndexWidth + 1)'(1) << ring_size_log2) - 1'b1;
  assign wrap_mask = index_t'((RingIndexWidth + 1)'(2) << ring_size_log2) - 1'b1;
  assign used = (producer + index_t'(busy) - consumer) & wrap_mask;
  assign room = used <= slot_mask;
  assign busy = state != CPL_IDLE;
  assign record_ready = rst_n && state == CPL_IDLE;

  // Address and data sides run independently
  assign mem.req_valid = request_open;
  assign mem.req_beats = AXI_LEN_W'(Beats);
  assign mem.data_valid = data_open;
  assign mem.data = record_q[AXI_DATA_W*beat+:AXI_DATA_W];
  assign mem.data_strb = '1;
  assign mem.data_last = beat == BeatWidth'(Beats - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CPL_IDLE;
      producer <= '0;
      request_open <= 1'b0;
      data_open <= 1'b0;
      beat <= '0;
    end else begin
      case (state)
        CPL_IDLE: begin
          if (record_valid) begin
            request_open <= 1'b1;
            data_open <= 1'b1;
            beat <= '0;
            state <= CPL_WRITE;
          end
        end
        CPL_WRITE: begin
          if (mem.req_ready) begin
            request_open <= 1'b0;
          end
          if (mem.data_ready) begin
            beat <= beat + 1'b1;
            if (mem.data_last) begin
              data_open <= 1'b0;
            end
          end
          if (!(request_open && !mem.req_ready) && !(data_open && !(mem.data_ready && mem.data_last))) begin
            state <= CPL_WAIT;
          end
        end
        CPL_WAIT: begin
          if (mem.done_valid) begin
            producer <= (producer + 1'b1) & wrap_mask;
            state <= CPL_IDLE;
          end
        end
        default: state <= CPL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == CPL_IDLE && record_valid) begin
      record_q <= record;
      mem.req_addr <= ring_base + (AXI_ADDR_W'(producer & slot_mask) << RecordShift);
    end
  end

endmodule
