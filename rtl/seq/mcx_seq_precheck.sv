// Inbound ESN inference and replay pre-check

module mcx_seq_precheck
  import mcx_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               start,
    input  logic                               start_esn,
    input  logic           [WINDOW_SIZE_W-1:0] start_window,
    input  logic           [             31:0] start_seq_low,
    input  replay_window_t                     rdata,
    output logic                               result_valid,
    output seq_t                               result_seq,
    output logic                               result_replay
);

  localparam int unsigned IndexW = $clog2(WINDOW_MAX);

  logic infer_valid;
  logic infer_esn;
  logic [WINDOW_SIZE_W-1:0] infer_window;
  logic [31:0] infer_low;

  logic [31:0] top_high;
  logic [31:0] top_low;
  logic [31:0] floor_low;
  logic above_floor;
  logic wide_low;
  logic [31:0] high;
  logic before_zero;

  logic check_valid;
  seq_t check_seq;
  seq_t check_top;
  seq_t check_floor;
  logic check_floor_negative;
  logic check_negative;
  logic check_bit;
  logic too_old;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      infer_valid  <= 1'b0;
      check_valid  <= 1'b0;
      result_valid <= 1'b0;
    end else begin
      infer_valid  <= start;
      check_valid  <= infer_valid;
      result_valid <= check_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      infer_esn <= start_esn;
      infer_window <= start_window;
      infer_low <= start_seq_low;
    end
  end

  // Infer the high half from the window top
  assign top_high = rdata.top[SEQ_W-1:32];
  assign top_low = rdata.top[31:0];
  assign floor_low = top_low - 32'(infer_window) + 32'd1;
  assign above_floor = infer_low >= floor_low;
  assign wide_low = top_low >= 32'(infer_window) - 32'd1;

  always_comb begin
    high = top_high;
    before_zero = 1'b0;
    if (wide_low && !above_floor) begin
      high = top_high + 32'd1;
    end else if (!wide_low && above_floor) begin
      high = top_high - 32'd1;
      before_zero = top_high == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (infer_valid) begin
      check_seq <= {infer_esn ? high : 32'd0, infer_low};
      check_negative <= infer_esn && before_zero;
      check_top <= rdata.top;
      check_bit <= rdata.bitmap[infer_low[IndexW-1:0]];
      {check_floor_negative, check_floor} <= {1'b0, rdata.top} - (SEQ_W + 1)'(infer_window);
    end
  end

  // Check against the window. The floor is taken one stage early, so a number is too old when it
  // is at or below the top less the window size, without a subtraction in this stage.
  assign too_old = !check_floor_negative && check_seq <= check_floor;

  always_ff @(posedge clk) begin
    if (check_valid) begin
      result_seq <= check_seq;
      result_replay <= check_negative || check_seq == '0 || too_old ||
          (check_seq <= check_top && check_bit);
    end
  end

endmodule
