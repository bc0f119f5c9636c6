// Deficit round robin of one direction
module mcx_drr_dir
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
#(
    parameter int unsigned TENANT_COUNT = TENANTS
) (
    input logic clk,
    input logic rst_n,

    input logic [TENANT_COUNT-1:0]               eligible,
    input logic                                  open,
    input logic [TENANT_COUNT-1:0][WEIGHT_W-1:0] weight,
    input logic [            15:0]               quantum,

    output logic     serve,
    output tenant_t  current,
    input  logic     grant,
    input  pkt_len_t grant_length,

    output drr_state_e state
);

  localparam logic signed [SIGNED_DEFICIT_W-1:0] NoDeficit = '0;

  logic signed [SIGNED_DEFICIT_W-1:0] deficit;
  logic [DEBT_W-1:0] debt[TENANT_COUNT];
  logic [WEIGHT_W-1:0] next_weight;
  logic [DEBT_W-1:0] next_debt;
  logic [DEFICIT_W-1:0] scaled;
  tenant_t start;
  logic found;
  tenant_t next;
  logic leave;

  // Next eligible queue after the current one
  assign start = current + 1'b1;

  mcx_ffs_from #(
      .N(TENANT_COUNT)
  ) u_next (
      .vector(eligible),
      .start (start),
      .found (found),
      .index (next)
  );

  // Serve while the deficit is positive, leave once it is spent or the queue is ineligible
  assign serve = state == DRR_SERVE && open && eligible[current] && deficit > NoDeficit;
  assign leave = state == DRR_SERVE && open && !serve;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= DRR_SEEK;
      current <= '0;
      deficit <= '0;
      next_weight <= '0;
      next_debt <= '0;
      scaled <= '0;
      for (int t = 0; t < TENANT_COUNT; t++) begin
        debt[t] <= '0;
      end
    end else begin
      case (state)
        DRR_SEEK: begin
          if (open && found) begin
            current <= next;
            next_weight <= weight[next] == '0 ? WEIGHT_W'(1) : weight[next];
            next_debt <= debt[next];
            state <= DRR_SCALE;
          end
        end

        DRR_SCALE: begin
          scaled <= DEFICIT_W'(next_weight * quantum);
          state  <= DRR_LOAD;
        end

        DRR_LOAD: begin
          deficit <= $signed({2'b00, scaled}) - $signed(SIGNED_DEFICIT_W'(next_debt));
          state   <= DRR_SERVE;
        end

        default: begin
          if (grant) begin
            deficit <= deficit - $signed(SIGNED_DEFICIT_W'(grant_length));
          end

          // Keep a debt, drop unspent credit
          if (leave) begin
            debt[current] <= deficit < NoDeficit ? DEBT_W'(-deficit) : '0;
            state <= DRR_SEEK;
          end
        end
      endcase
    end
  end

endmodule
