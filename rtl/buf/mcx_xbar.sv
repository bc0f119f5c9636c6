// iSLIP read crossbar

module mcx_xbar
  import mcx_pkg::*;
#(
    parameter int unsigned WINDOW = 8,
    localparam int unsigned SlotWidth = $clog2(WINDOW)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   cycle_odd,
           mcx_cell_rd_if.server                   rd          [XBAR_OUTPUTS],
    output logic                 [      BANKS-1:0] bank_rd_en,
    output logic                 [BANK_ADDR_W-1:0] bank_rd_addr[       BANKS],
    input  logic                 [     CELL_W-1:0] bank_rd_data[       BANKS]
);

  // Two banks read in each cycle, told apart by bank bit 1
  localparam int unsigned PAIR = 2;
  localparam int unsigned OutputWidth = XBAR_OUTPUT_W;

  typedef struct packed {
    logic                   valid;
    logic [OutputWidth-1:0] out;
    logic [SlotWidth-1:0]   slot;
    logic [BANK_W-1:0]      bank;
  } issue_t;

  logic                      read_parity;
  logic   [      WINDOW-1:0] requested     [XBAR_OUTPUTS];
  logic   [      WINDOW-1:0] ack_q         [XBAR_OUTPUTS];
  logic   [XBAR_OUTPUTS-1:0] want          [        PAIR];
  logic   [   SlotWidth-1:0] pick          [XBAR_OUTPUTS] [PAIR];
  page_t                     pick_page     [XBAR_OUTPUTS] [PAIR];
  logic   [ OutputWidth-1:0] grant_pointer [       BANKS];
  logic   [      BANK_W-1:0] accept_pointer[XBAR_OUTPUTS];
  logic   [ OutputWidth-1:0] start         [        PAIR];
  logic                      first_found   [        PAIR];
  logic   [ OutputWidth-1:0] first_grant   [        PAIR];
  logic                      first_accepted[        PAIR];
  logic   [XBAR_OUTPUTS-1:0] first_matched;
  logic   [XBAR_OUTPUTS-1:0] second_want   [        PAIR];
  logic                      second_found  [        PAIR];
  logic   [ OutputWidth-1:0] second_grant  [        PAIR];
  logic                      match_valid   [        PAIR];
  logic   [ OutputWidth-1:0] match_out     [        PAIR];
  issue_t                    issue_q       [        PAIR];
  issue_t                    data_q        [        PAIR];
  logic   [XBAR_OUTPUTS-1:0] resp_valid_q;
  logic   [   SlotWidth-1:0] resp_slot_q   [XBAR_OUTPUTS];

  // Banks in read phase next cycle
  assign read_parity = !cycle_odd;

  // Requests by bank from each output window
  for (genvar o = 0; o < XBAR_OUTPUTS; o++) begin : g_out
    logic  [WINDOW-1:0] live;
    page_t [WINDOW-1:0] pages;

    assign requested[o] = rd[o].req_valid;
    assign live = requested[o] & ~ack_q[o];
    assign pages = rd[o].req_page;

    for (genvar k = 0; k < PAIR; k++) begin : g_pair
      logic [WINDOW-1:0] hit;
      logic found;

      for (genvar s = 0; s < WINDOW; s++) begin : g_slot
        assign hit[s] = live[s] && cell_bank(pages[s], rd[o].req_cell[s]) == {k[0], read_parity};
      end

      // Oldest wanted cell of this bank from the window head
      mcx_ffs_from #(
          .N(WINDOW)
      ) u_pick (
          .vector(hit),
          .start (rd[o].req_head),
          .found (found),
          .index (pick[o][k])
      );

      assign want[k][o] = found;
      assign pick_page[o][k] = pages[pick[o][k]];
    end

    assign rd[o].req_ack = ack_q[o];
  end

  // First iteration grants
  for (genvar k = 0; k < PAIR; k++) begin : g_grant
    assign start[k] = grant_pointer[{k[0], read_parity}];

    mcx_ffs_from #(
        .N(XBAR_OUTPUTS)
    ) u_first (
        .vector(want[k]),
        .start (start[k]),
        .found (first_found[k]),
        .index (first_grant[k])
    );

    // Second iteration for a bank whose first grant was declined
    assign second_want[k] = want[k] & ~first_matched;

    mcx_ffs_from #(
        .N(XBAR_OUTPUTS)
    ) u_second (
        .vector(second_want[k]),
        .start (start[k]),
        .found (second_found[k]),
        .index (second_grant[k])
    );
  end

  // Accept one grant per output from its accept pointer
  always_comb begin
    logic both;
    logic prefer_high;
    logic [BANK_W-1:0] low_bank;

    low_bank = {1'b0, read_parity};
    both = first_found[0] && first_found[1] && first_grant[0] == first_grant[1];
    prefer_high = accept_pointer[first_grant[0]] > low_bank
        && accept_pointer[first_grant[0]] <= {1'b1, read_parity};
    first_accepted[0] = first_found[0] && !(both && prefer_high);
    first_accepted[1] = first_found[1] && !(both && !prefer_high);

    first_matched = '0;
    for (int k = 0; k < PAIR; k++) begin
      if (first_accepted[k]) begin
        first_matched[first_grant[k]] = 1'b1;
      end
    end

  end

  // Matches after both iterations
  for (genvar k = 0; k < PAIR; k++) begin : g_match
    assign match_valid[k] = first_accepted[k] || second_found[k];
    assign match_out[k]   = first_accepted[k] ? first_grant[k] : second_grant[k];
  end

  // Pointers move only on accepted first-iteration grants
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        grant_pointer[b] <= '0;
      end
      for (int o = 0; o < XBAR_OUTPUTS; o++) begin
        accept_pointer[o] <= '0;
      end
    end else begin
      for (int k = 0; k < PAIR; k++) begin
        if (first_accepted[k]) begin
          grant_pointer[{k[0], read_parity}] <= first_grant[k] + 1'b1;
          accept_pointer[first_grant[k]] <= {k[0], read_parity} + 1'b1;
        end
      end
    end
  end

  // Issue reads and acknowledge the slots taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int o = 0; o < XBAR_OUTPUTS; o++) begin
        ack_q[o] <= '0;
      end
      for (int k = 0; k < PAIR; k++) begin
        issue_q[k] <= '0;
        data_q[k]  <= '0;
      end
      bank_rd_en <= '0;
    end else begin
      for (int o = 0; o < XBAR_OUTPUTS; o++) begin
        ack_q[o] <= '0;
      end
      bank_rd_en <= '0;
      for (int k = 0; k < PAIR; k++) begin
        issue_q[k].valid <= match_valid[k];
        issue_q[k].out   <= match_out[k];
        issue_q[k].slot  <= pick[match_out[k]][k];
        issue_q[k].bank  <= {k[0], read_parity};
        if (match_valid[k]) begin
          ack_q[match_out[k]][pick[match_out[k]][k]] <= 1'b1;
          bank_rd_en[{k[0], read_parity}] <= 1'b1;
        end
        data_q[k] <= issue_q[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < PAIR; k++) begin
      bank_rd_addr[{k[0], read_parity}] <= page_bank_addr(pick_page[match_out[k]][k]);
    end
  end

  // Route bank data to its output
  for (genvar o = 0; o < XBAR_OUTPUTS; o++) begin : g_resp
    logic              hit_low;
    logic              hit_high;
    logic [CELL_W-1:0] resp_data_q;

    assign hit_low  = data_q[0].valid && data_q[0].out == OutputWidth'(o);
    assign hit_high = data_q[1].valid && data_q[1].out == OutputWidth'(o);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        resp_valid_q[o] <= 1'b0;
      end else begin
        resp_valid_q[o] <= hit_low || hit_high;
      end
    end

    always_ff @(posedge clk) begin
      if (hit_low || hit_high) begin
        resp_slot_q[o] <= hit_high ? data_q[1].slot : data_q[0].slot;
        resp_data_q <= hit_high ? bank_rd_data[data_q[1].bank] : bank_rd_data[data_q[0].bank];
      end
    end

    assign rd[o].resp_valid = resp_valid_q[o];
    assign rd[o].resp_slot  = resp_slot_q[o];
    assign rd[o].resp_data  = resp_data_q;
  end

endmodule
