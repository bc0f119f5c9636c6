// Crossbar grant checker

module mcx_xbar_chk
  import mcx_pkg::*;
#(
    parameter  int unsigned WINDOW    = 8,
    localparam int unsigned SlotWidth = $clog2(WINDOW)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic  [      WINDOW-1:0]            requested     [XBAR_OUTPUTS],
    input logic  [      WINDOW-1:0][BANKS-1:0] requested_bank[XBAR_OUTPUTS],
    input page_t [      WINDOW-1:0]            requested_page[XBAR_OUTPUTS],
    input logic  [      WINDOW-1:0]            requested_cell[XBAR_OUTPUTS],
    input logic  [      WINDOW-1:0]            ack           [XBAR_OUTPUTS],
    input logic  [XBAR_OUTPUTS-1:0]            resp_valid,
    input logic  [   SlotWidth-1:0]            resp_slot     [XBAR_OUTPUTS],
    input logic  [       BANKS-1:0]            bank_rd_en
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  for (genvar o = 0; o < XBAR_OUTPUTS; o++) begin : g_out
    logic [WINDOW-1:0] out_ack;
    logic [WINDOW-1:0] out_requested;
    logic [SlotWidth-1:0] out_slot;

    logic [WINDOW-1:0] requested_q;
    logic [WINDOW-1:0] ack_q;
    logic [WINDOW-1:0] ack_qq;

    assign out_ack = ack[o];
    assign out_requested = requested[o];
    assign out_slot = resp_slot[o];

    // Keep past values in registers, because Verilator 5.052 reads $past of a signal declared in a
    // generate loop from the first iteration
    always_ff @(posedge clk) begin
      requested_q <= out_requested;
      ack_q <= out_ack;
      ack_qq <= ack_q;
    end

    for (genvar s = 0; s < WINDOW; s++) begin : g_slot
      logic [BANKS-1:0] slot_bank;
      logic [BANKS-1:0] expected_bank;

      assign slot_bank = requested_bank[o][s];
      assign expected_bank = requested[o][s] ? BANKS'(1) << cell_bank(
          requested_page[o][s], requested_cell[o][s]
      ) : '0;

      a_bank_of_page :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) slot_bank == expected_bank)
      else
        $error(
            "output %0d slot %0d asks bank one-hot %b, its page gives %b",
            o,
            s,
            slot_bank,
            expected_bank
        );
    end

    a_ack_onehot :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(out_ack))
    else $error("output %0d given two cells in one cycle", o);

    a_ack_requested :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_ack != '0 |-> (requested_q & out_ack) == out_ack)
    else $error("output %0d acknowledged a slot it did not request", o);

    a_ack_not_repeated :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (out_ack & ack_q) == '0)
    else $error("output %0d slot acknowledged twice", o);

    a_resp_after_ack :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) resp_valid[o] |-> ack_qq == WINDOW'(1) << out_slot)
    else $error("output %0d response for slot %0d without its ack two cycles earlier", o, out_slot);

    a_resp_follows_ack :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_ack != '0 |-> ##2 resp_valid[o])
    else $error("output %0d response missing", o);
  end

  // Count acks of all outputs; with one ack per output this gives one match per output
  int unsigned acks_total;

  always_comb begin
    acks_total = 0;
    for (int o = 0; o < XBAR_OUTPUTS; o++) begin
      acks_total += $countones(ack[o]);
    end
  end

  a_one_match_per_output :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) acks_total == $countones(
      bank_rd_en
  ))
  else $error("bank reads and matched outputs differ, two banks served one output");

  a_two_reads :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $countones(bank_rd_en) <= 2)
  else $error("more than two banks read in one cycle");

endmodule
