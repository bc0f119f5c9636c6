// Bank write arbitration of the packet buffer

module mcx_buf_wr_arb
  import mcx_pkg::*;
#(
    parameter  int unsigned INGRESS = 2,
    localparam int unsigned WRITERS = INGRESS + LANES
) (
    input logic clk,
    input logic rst_n,

    // Bank phase
    output logic cycle_odd,

    // Cell writers, ingress first
    input  logic  [WRITERS-1:0] wr_valid,
    output logic  [WRITERS-1:0] wr_ready,
    input  page_t               wr_page [WRITERS],
    input  logic  [WRITERS-1:0] wr_cell,
    input  logic  [ CELL_W-1:0] wr_data [WRITERS],

    // Bank writes, a cycle after the grant
    output logic [      BANKS-1:0] wr_en_q,
    output logic [BANK_ADDR_W-1:0] wr_addr_q[BANKS],
    output logic [     CELL_W-1:0] wr_data_q[BANKS]
);

  // Alternate the bank phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_odd <= 1'b0;
    end else begin
      cycle_odd <= !cycle_odd;
    end
  end

  // Bank write arbitration one cycle ahead of the write phase
  logic [WRITERS-1:0] bank_grant[BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_wr_arb
    localparam logic [BANK_W-1:0] Bank = BANK_W'(b);
    logic [WRITERS-1:0] eligible;
    logic [INGRESS-1:0] ingress_grant;
    logic [LANES-1:0] lane_grant;
    logic ingress_any;
    logic [$clog2(INGRESS)-1:0] ingress_index;
    logic [$clog2(LANES)-1:0] lane_index;
    logic [$clog2(WRITERS)-1:0] winner;

    for (genvar w = 0; w < WRITERS; w++) begin : g_elig
      assign eligible[w] = wr_valid[w] && cell_bank(
          wr_page[w], wr_cell[w]
      ) == Bank && Bank[0] == cycle_odd;
    end

    assign ingress_any = |eligible[INGRESS-1:0];

    mcx_arb_rr #(
        .N(INGRESS)
    ) u_ingress (
        .clk(clk),
        .rst_n(rst_n),
        .req(eligible[INGRESS-1:0]),
        .advance(1'b1),
        .grant(ingress_grant),
        .grant_index(ingress_index)
    );

    mcx_arb_rr #(
        .N(LANES)
    ) u_lanes (
        .clk(clk),
        .rst_n(rst_n),
        .req(eligible[WRITERS-1:INGRESS]),
        .advance(!ingress_any),
        .grant(lane_grant),
        .grant_index(lane_index)
    );

    assign bank_grant[b] = ingress_any ? {{LANES{1'b0}}, ingress_grant} : {lane_grant, {INGRESS{1'b0}}};
    assign winner = ingress_any ? $clog2(
        WRITERS
    )'(ingress_index) : $clog2(
        WRITERS
    )'(lane_index) + $clog2(
        WRITERS
    )'(INGRESS);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_en_q[b] <= 1'b0;
      end else begin
        wr_en_q[b] <= |eligible;
      end
    end

    always_ff @(posedge clk) begin
      if (|eligible) begin
        wr_addr_q[b] <= page_bank_addr(wr_page[winner]);
        wr_data_q[b] <= wr_data[winner];
      end
    end
  end

  always_comb begin
    wr_ready = '0;
    for (int b = 0; b < BANKS; b++) begin
      wr_ready = wr_ready | bank_grant[b];
    end
  end

endmodule
