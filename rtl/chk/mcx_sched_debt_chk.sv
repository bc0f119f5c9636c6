// DRR debt and charge checks of one direction
module mcx_sched_debt_chk
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
#(
    parameter int unsigned TENANT_COUNT = TENANTS
) (
    input logic                               clk,
    input logic                               rst_n,
    input drr_state_e                         state,
    input tenant_t                            current,
    input logic                               leave,
    input logic                               grant,
    input pkt_len_t                           grant_length,
    input logic signed [SIGNED_DEFICIT_W-1:0] deficit,
    input logic        [          DEBT_W-1:0] next_debt
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic [DEBT_W-1:0] expected_debt[TENANT_COUNT];
  logic granted;
  logic signed [SIGNED_DEFICIT_W-1:0] charged;

  // Record what each turn leaves behind: its debt, or nothing once the credit is dropped
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_debt <= '{default: '0};
    end else if (leave) begin
      expected_debt[current] <= deficit < 0 ? DEBT_W'(-deficit) : '0;
    end
  end

  a_debt_carried :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      state == DRR_LOAD |-> next_debt == expected_debt[current])
  else
    $error(
        "queue of tenant %0d starts its turn with a debt of %0d bytes, %0d were left at its last turn",
        current,
        next_debt,
        expected_debt[current]
    );

  // Deficit that each pick must leave in the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted <= 1'b0;
    end else begin
      granted <= grant;
    end
    charged <= deficit - $signed(SIGNED_DEFICIT_W'(grant_length));
  end

  a_grant_charged :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) granted |-> deficit == charged)
  else $error("a pick was not charged to the deficit");

  c_debt_carried :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) state == DRR_LOAD && next_debt != '0);

endmodule
