// Engine status for the register file

module mcx_engine_status
  import mcx_pkg::*;
#(
    parameter int unsigned SETTLE_CYCLES = 16,
    parameter int unsigned FRAME_COUNT_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Frames entering and leaving the parsers
    input logic [DIRS-1:0] frame_start,
    input logic [DIRS-1:0] frame_parsed,

    // Work held elsewhere
    input logic [PAGE_COUNT_W-1:0] free_pages,
    input logic                    cmd_busy,
    input logic                    egress_busy,

    // Reset clearing of the units
    input logic units_cleared,

    output logic idle,
    output logic ready
);

  localparam int unsigned SettleWidth = $clog2(SETTLE_CYCLES + 1);
  localparam logic [SettleWidth-1:0] SettleDone = SettleWidth'(SETTLE_CYCLES);

  logic [DIRS-1:0][FRAME_COUNT_W-1:0] in_parser;
  logic quiet;
  logic [SettleWidth-1:0] settle;

  // Count frames inside the parsers
  // A parser reports every frame it started, truncated ones too, so the count returns to zero.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_parser <= '0;
    end else begin
      for (int d = 0; d < DIRS; d++) begin
        in_parser[d] <= in_parser[d] + FRAME_COUNT_W'(frame_start[d]) -
            FRAME_COUNT_W'(frame_parsed[d]);
      end
    end
  end

  assign quiet = in_parser == '0 && free_pages == PAGE_COUNT_W'(PAGES) && !cmd_busy &&
      !egress_busy && !(|frame_start);

  // Hold off idle across unit pipelines
  // Work moves between units through a few registers where none of the inputs above sees it, so
  // idle is reported only after the engine has been quiet for SETTLE_CYCLES in a row.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle <= SettleDone;
    end else if (!quiet) begin
      settle <= '0;
    end else if (settle != SettleDone) begin
      settle <= settle + 1'b1;
    end
  end

  assign idle = settle == SettleDone;

  // Register readiness
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else begin
      ready <= units_cleared;
    end
  end

endmodule
