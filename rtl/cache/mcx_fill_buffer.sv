// Context fill buffer
module mcx_fill_buffer
  import mcx_pkg::*;
  import mcx_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read data from memory, beats of different IDs in any interleaving
    input  logic                   resp_valid,
    output logic                   resp_ready,
    input  logic  [AXI_DATA_W-1:0] resp_data,
    input  logic                   resp_last,
    input  logic                   resp_error,
    input  mshr_t                  resp_id,

    // Whole records in the order their last beats arrived
    output logic    record_valid,
    input  logic    record_ready,
    output mshr_t   record_id,
    output logic    record_error,
    output record_t record
);

  localparam int unsigned BeatWidth = $clog2(CTX_RECORD_BEATS);
  localparam int unsigned Depth = MSHRS * CTX_RECORD_BEATS;

  typedef logic [BeatWidth-1:0] beat_t;

  typedef enum logic [1:0] {
    UNLOAD_IDLE,
    UNLOAD_READ,
    UNLOAD_HOLD
  } unload_state_e;

  unload_state_e state;

  beat_t beat[MSHRS];
  logic [MSHRS-1:0] burst_error;
  logic take;
  logic done_push;
  logic done_valid;
  mshr_t done_id;
  logic done_error;

  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker
  logic done_ready;
  logic [$clog2(MSHRS+1)-1:0] done_count;
  // verilator lint_on UNUSEDSIGNAL

  beat_t read_beat;
  logic read_enable;
  logic read_q;
  beat_t read_beat_q;
  logic [AXI_DATA_W-1:0] read_data;

  // Every beat lands at once, so no ID waits behind another
  assign resp_ready = rst_n;
  assign take = resp_valid && resp_ready;
  assign done_push = take && resp_last;

  // Beat count and error of every open burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int m = 0; m < MSHRS; m++) begin
        beat[m] <= '0;
      end
      burst_error <= '0;
    end else if (take) begin
      beat[resp_id] <= resp_last ? '0 : beat[resp_id] + 1'b1;
      burst_error[resp_id] <= !resp_last && (burst_error[resp_id] || resp_error);
    end
  end

  mcx_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(AXI_DATA_W)
  ) u_beats (
      .clk  (clk),
      .ren  (read_enable),
      .raddr({record_id, read_beat}),
      .rdata(read_data),
      .wen  (take),
      .waddr({resp_id, beat[resp_id]}),
      .wdata(resp_data)
  );

  // Completed bursts; each MSHR has at most one read outstanding, so the queue never fills
  mcx_fifo #(
      .WIDTH(MSHR_W + 1),
      .DEPTH(MSHRS)
  ) u_done (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(done_push),
      .in_ready(done_ready),
      .in_data({resp_id, burst_error[resp_id] || resp_error}),
      .out_valid(done_valid),
      .out_ready(record_valid && record_ready),
      .out_data({done_id, done_error}),
      .count(done_count)
  );

  assign record_id = done_id;
  assign record_error = done_error;

  // Unload the oldest completed burst into the record register
  assign read_enable = state == UNLOAD_READ;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= UNLOAD_IDLE;
      read_beat <= '0;
      read_q <= 1'b0;
    end else begin
      read_q <= read_enable;
      case (state)
        UNLOAD_IDLE: begin
          if (done_valid) begin
            state <= UNLOAD_READ;
          end
        end
        UNLOAD_READ: begin
          read_beat <= read_beat + 1'b1;
          if (read_beat == '1) begin
            state <= UNLOAD_HOLD;
          end
        end
        UNLOAD_HOLD: begin
          if (record_ready && !read_q) begin
            state <= UNLOAD_IDLE;
          end
        end
        default: state <= UNLOAD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    read_beat_q <= read_beat;
    if (read_q) begin
      record[AXI_DATA_W*read_beat_q+:AXI_DATA_W] <= read_data;
    end
  end

  assign record_valid = state == UNLOAD_HOLD && !read_q;

endmodule
