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

  logic                                 read_parity;
  // The bank one-hot carries the request valid and cell, which only the bound checker reads
  // verilator lint_off UNUSEDSIGNAL
  logic   [      WINDOW-1:0]            requested             [XBAR_OUTPUTS];
  logic   [      WINDOW-1:0]            requested_cell        [XBAR_OUTPUTS];
  // verilator lint_on UNUSEDSIGNAL
  logic   [      WINDOW-1:0][BANKS-1:0] requested_bank        [XBAR_OUTPUTS];
  logic   [      WINDOW-1:0][BANKS-1:0] held_bank             [XBAR_OUTPUTS];
  logic   [   SlotWidth-1:0]            held_head             [XBAR_OUTPUTS];
  page_t  [      WINDOW-1:0]            requested_page        [XBAR_OUTPUTS];
  logic   [      WINDOW-1:0]            ack_q                 [XBAR_OUTPUTS];
  logic   [      WINDOW-1:0]            ack_port_q            [XBAR_OUTPUTS];
  logic   [      WINDOW-1:0]            ack_next              [XBAR_OUTPUTS];
  logic   [XBAR_OUTPUTS-1:0]            want                  [        PAIR];
  logic   [   SlotWidth-1:0]            pick                  [XBAR_OUTPUTS] [PAIR];
  logic   [      WINDOW-1:0]            pick_onehot           [XBAR_OUTPUTS] [PAIR];
  logic   [ OutputWidth-1:0]            grant_pointer         [       BANKS];
  logic   [      BANK_W-1:0]            accept_pointer        [XBAR_OUTPUTS];
  logic   [XBAR_OUTPUTS-1:0]            start_mask            [        PAIR];
  logic   [XBAR_OUTPUTS-1:0]            prefer_high_by_output;
  logic                                 first_found           [        PAIR];
  logic   [XBAR_OUTPUTS-1:0]            first_grant           [        PAIR];
  logic                                 first_accepted        [        PAIR];
  logic   [XBAR_OUTPUTS-1:0]            first_matched;
  logic   [XBAR_OUTPUTS-1:0]            second_want           [        PAIR];
  logic                                 second_found          [        PAIR];
  logic   [XBAR_OUTPUTS-1:0]            second_grant          [        PAIR];
  logic                                 match_valid           [        PAIR];
  logic   [XBAR_OUTPUTS-1:0]            match_grant           [        PAIR];
  logic   [ OutputWidth-1:0]            match_out             [        PAIR];
  logic   [   SlotWidth-1:0]            match_slot            [        PAIR];
  page_t                                match_page            [        PAIR];
  issue_t                               issue_q               [        PAIR];
  issue_t                               data_q                [        PAIR];
  logic   [XBAR_OUTPUTS-1:0]            resp_valid_q;
  logic   [   SlotWidth-1:0]            resp_slot_q           [XBAR_OUTPUTS];

  // Lowest set bit, one-hot
  function automatic logic [XBAR_OUTPUTS-1:0] lowest_one(input logic [XBAR_OUTPUTS-1:0] vector);
    logic seen;
    seen = 1'b0;
    for (int o = 0; o < XBAR_OUTPUTS; o++) begin
      lowest_one[o] = vector[o] && !seen;
      seen = seen || vector[o];
    end
  endfunction

  // First set bit at or after the pointer, one-hot
  function automatic logic [XBAR_OUTPUTS-1:0] first_from(
      input logic [XBAR_OUTPUTS-1:0] vector, input logic [XBAR_OUTPUTS-1:0] at_or_after);
    logic [XBAR_OUTPUTS-1:0] upper;
    upper = vector & at_or_after;
    return upper != '0 ? lowest_one(upper) : lowest_one(vector);
  endfunction

  function automatic logic [OutputWidth-1:0] output_index(input logic [XBAR_OUTPUTS-1:0] onehot);
    output_index = '0;
    for (int o = 0; o < XBAR_OUTPUTS; o++) begin
      output_index |= onehot[o] ? OutputWidth'(o) : '0;
    end
  endfunction

  // Banks in read phase next cycle
  assign read_parity = !cycle_odd;

  // Requests by bank from each output window
  for (genvar o = 0; o < XBAR_OUTPUTS; o++) begin : g_out
    assign requested[o] = rd[o].req_valid;
    assign requested_bank[o] = rd[o].req_bank;
    assign requested_page[o] = rd[o].req_page;
    assign requested_cell[o] = rd[o].req_cell;

    // Register the bank requests and the window head at the border, so that the match starts
    // from crossbar flops. The copy is one cycle old, so a slot acked in the last cycle is masked
    // on the way in as well as at the match, until its owner has cleared the request.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_bank[o] <= '0;
        held_head[o] <= '0;
      end else begin
        for (int s = 0; s < WINDOW; s++) begin
          held_bank[o][s] <= ack_q[o][s] ? '0 : requested_bank[o][s];
        end
        held_head[o] <= rd[o].req_head;
      end
    end

    for (genvar k = 0; k < PAIR; k++) begin : g_pair
      logic [WINDOW-1:0] hit;

      for (genvar s = 0; s < WINDOW; s++) begin : g_slot
        assign hit[s] = held_bank[o][s][{k[0], read_parity}] && !ack_q[o][s];
      end

      assign want[k][o] = hit != '0;

      // Oldest wanted cell of this bank from the window head
      /* verilator lint_off PINCONNECTEMPTY */
      mcx_ffs_from #(
          .N(WINDOW)
      ) u_pick (
          .vector(hit),
          .start (held_head[o]),
          .found (),
          .index (pick[o][k])
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign pick_onehot[o][k] = WINDOW'(1) << pick[o][k];
    end

    // Drive the acks from their own registers, because ack_q also loads the match and the lane
    // border has little time for req_ack
    assign rd[o].req_ack = ack_port_q[o];
  end

  // Pointer state ahead of the requests
  for (genvar k = 0; k < PAIR; k++) begin : g_start
    assign start_mask[k] = {XBAR_OUTPUTS{1'b1}} << grant_pointer[{k[0], read_parity}];
  end

  for (genvar o = 0; o < XBAR_OUTPUTS; o++) begin : g_prefer
    assign prefer_high_by_output[o] = accept_pointer[o] > {1'b0, read_parity}
        && accept_pointer[o] <= {1'b1, read_parity};
  end

  // First iteration grants
  for (genvar k = 0; k < PAIR; k++) begin : g_first
    assign first_grant[k] = first_from(want[k], start_mask[k]);
    assign first_found[k] = want[k] != '0;
  end

  // Accept one grant per output from its accept pointer
  // Both grants of a collision name the same output, so the matched set is their union whichever
  // bank is accepted. The second iteration starts from it without waiting for the accept.
  always_comb begin
    logic both;
    logic prefer_high;

    both = (first_grant[0] & first_grant[1]) != '0;
    prefer_high = (first_grant[0] & prefer_high_by_output) != '0;
    first_accepted[0] = first_found[0] && !(both && prefer_high);
    first_accepted[1] = first_found[1] && !(both && !prefer_high);
    first_matched = first_grant[0] | first_grant[1];
  end

  // Second iteration for a bank whose first grant was declined
  for (genvar k = 0; k < PAIR; k++) begin : g_second
    assign second_want[k]  = want[k] & ~first_matched;
    assign second_found[k] = second_want[k] != '0;
    assign second_grant[k] = first_from(second_want[k], start_mask[k]);
  end

  // Matches after both iterations
  for (genvar k = 0; k < PAIR; k++) begin : g_match
    assign match_valid[k] = first_accepted[k] || second_found[k];
    assign match_grant[k] = first_accepted[k] ? first_grant[k] : second_grant[k];
    assign match_out[k]   = output_index(match_grant[k]);

    always_comb begin
      match_slot[k] = '0;
      match_page[k] = '0;
      for (int o = 0; o < XBAR_OUTPUTS; o++) begin
        match_slot[k] |= match_grant[k][o] ? pick[o][k] : '0;
        match_page[k] |= match_grant[k][o] ? requested_page[o][pick[o][k]] : '0;
      end
    end
  end

  // Acknowledge the picked slot of each matched output
  always_comb begin
    for (int o = 0; o < XBAR_OUTPUTS; o++) begin
      ack_next[o] = '0;
      for (int k = 0; k < PAIR; k++) begin
        ack_next[o] |= match_grant[k][o] ? pick_onehot[o][k] : '0;
      end
    end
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
          grant_pointer[{k[0], read_parity}] <= output_index(first_grant[k]) + 1'b1;
          for (int o = 0; o < XBAR_OUTPUTS; o++) begin
            if (first_grant[k][o]) begin
              accept_pointer[o] <= {k[0], read_parity} + 1'b1;
            end
          end
        end
      end
    end
  end

  // Issue reads and acknowledge the slots taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int o = 0; o < XBAR_OUTPUTS; o++) begin
        ack_q[o] <= '0;
        ack_port_q[o] <= '0;
      end
      for (int k = 0; k < PAIR; k++) begin
        issue_q[k] <= '0;
        data_q[k]  <= '0;
      end
      bank_rd_en <= '0;
    end else begin
      for (int o = 0; o < XBAR_OUTPUTS; o++) begin
        ack_q[o] <= ack_next[o];
        ack_port_q[o] <= ack_next[o];
      end
      bank_rd_en <= '0;
      for (int k = 0; k < PAIR; k++) begin
        issue_q[k].valid <= match_valid[k];
        issue_q[k].out   <= match_out[k];
        issue_q[k].slot  <= match_slot[k];
        issue_q[k].bank  <= {k[0], read_parity};
        if (match_valid[k]) begin
          bank_rd_en[{k[0], read_parity}] <= 1'b1;
        end
        data_q[k] <= issue_q[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < PAIR; k++) begin
      bank_rd_addr[{k[0], read_parity}] <= page_bank_addr(match_page[k]);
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
