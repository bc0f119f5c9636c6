// In-flight byte returns to the scheduler

module mcx_inflight_return
  import mcx_pkg::*;
#(
    localparam int unsigned UNSENT_W  = PKT_LEN_W + 2,
    localparam int unsigned PENDING_W = 26
) (
    input logic clk,
    input logic rst_n,

    // Bytes sent or dropped in one cycle, per direction
    input logic [DIRS-1:0]               unsent_valid,
    input logic [DIRS-1:0][UNSENT_W-1:0] unsent_bytes,

    // One return per cycle
    output logic     return_valid,
    output dir_e     return_dir,
    output pkt_len_t return_length
);

  localparam logic [PENDING_W-1:0] MaxReturn = PENDING_W'({PKT_LEN_W{1'b1}});

  logic [DIRS-1:0][PENDING_W-1:0] pending;
  logic [DIRS-1:0] waiting;
  logic favor_in;
  logic pick_valid;
  dir_e pick_dir;
  logic [PENDING_W-1:0] pick_amount;

  // Pick a direction with bytes waiting
  // The scheduler takes one direction per cycle, while commit can return both in one cycle, so
  // the bytes are held here and handed over in turn. At most PKT_LEN_W bits go in one return.
  for (genvar d = 0; d < DIRS; d++) begin : g_waiting
    assign waiting[d] = pending[d] != '0;
  end

  always_comb begin
    pick_valid = |waiting;
    if (waiting[DIR_IN] && (favor_in || !waiting[DIR_OUT])) begin
      pick_dir = DIR_IN;
    end else begin
      pick_dir = DIR_OUT;
    end
    pick_amount = pending[pick_dir] > MaxReturn ? MaxReturn : pending[pick_dir];
  end

  // Accumulate and hand over
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      favor_in <= 1'b0;
      return_valid <= 1'b0;
    end else begin
      for (int d = 0; d < DIRS; d++) begin
        pending[d] <= pending[d] +
            (unsent_valid[d] ? PENDING_W'(unsent_bytes[d]) : '0) -
            (pick_valid && pick_dir == dir_e'(d) ? pick_amount : '0);
      end
      if (pick_valid) begin
        favor_in <= pick_dir == DIR_OUT;
      end
      return_valid <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    return_dir <= pick_dir;
    return_length <= pkt_len_t'(pick_amount);
  end

endmodule
