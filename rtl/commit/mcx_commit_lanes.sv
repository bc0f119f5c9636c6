// Lane result intake

module mcx_commit_lanes
  import mcx_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             running,
           mcx_lane_done_if.sink                             lane_done     [LANES],
    output logic                                             done_valid,
    output lane_done_t                                       done,
    output tag_t                 [LANES-1:0]                 progress_tag,
    output logic                 [LANES-1:0][PAGE_COUNT_W:0] progress_cells
);

  logic [LANES-1:0] request;
  logic [LANES-1:0] grant;
  logic [LANE_W-1:0] grant_index;
  logic [LANES-1:0] held_valid;
  lane_done_t results[2**LANE_W];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // Register each lane result at the lane border, with ready from a flop, so neither the
    // result nor its ready crosses the border and the arbiter in one cycle
    assign lane_done[lane].done_ready = rst_n && running && !held_valid[lane];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_valid[lane] <= 1'b0;
      end else if (lane_done[lane].done_ready) begin
        held_valid[lane] <= lane_done[lane].done_valid;
      end else if (grant[lane]) begin
        held_valid[lane] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (lane_done[lane].done_ready) begin
        results[lane] <= lane_done[lane].done;
      end
    end

    // Take one held result per cycle, round robin
    assign request[lane] = held_valid[lane];

    // Latch write progress for egress
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        progress_tag[lane]   <= '0;
        progress_cells[lane] <= '0;
      end else begin
        if (lane_done[lane].progress_valid) begin
          progress_tag[lane]   <= lane_done[lane].progress_tag;
          progress_cells[lane] <= lane_done[lane].progress_cells;
        end
      end
    end
  end

  mcx_arb_rr #(
      .N(LANES)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(request),
      .advance(1'b1),
      .grant(grant),
      .grant_index(grant_index)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= |grant;
    end
  end

  // Pad the results to every lane number, so every grant index reads a defined entry
  for (genvar lane = LANES; lane < 2 ** LANE_W; lane++) begin : g_pad
    assign results[lane] = '0;
  end

  always_ff @(posedge clk) begin
    if (|grant) begin
      done <= results[grant_index];
    end
  end

endmodule
