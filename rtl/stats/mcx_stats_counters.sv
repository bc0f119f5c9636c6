// Fourteen-counter array
module mcx_stats_counters
  import mcx_pkg::*;
#(
    parameter int unsigned DEPTH = SLOTS,
    parameter bit CLEAR_ON_RESET = 1'b0,
    localparam int unsigned AddrWidth = $clog2(DEPTH),
    localparam int unsigned Width = COUNTERS * 64
) (
    input logic clk,
    input logic rst_n,

    input logic                         update_valid,
    input logic         [AddrWidth-1:0] update_addr,
    input logic                         update_sent,
    input drop_reason_e                 update_reason,
    input pkt_len_t                     update_length,

    input  logic                 side_read_valid,
    output logic                 side_read_ready,
    input  logic [AddrWidth-1:0] side_read_addr,
    output logic                 side_resp_valid,
    output logic [    Width-1:0] side_resp_data,
    input  logic                 load_valid,
    output logic                 load_ready,
    input  logic [AddrWidth-1:0] load_addr,
    input  logic [    Width-1:0] load_data,

    output logic cleared
);

  typedef struct packed {
    logic         sent;
    drop_reason_e reason;
    pkt_len_t     length;
  } change_t;

  typedef logic [COUNTERS-1:0][63:0] counters_t;

  change_t update_change;
  change_t s1_change;
  counters_t s1_base;
  counters_t s1_next;
  counters_t s2_next;
  logic [3:0] drop_index;

  // Stage 2 values that only the lifetime array needs
  // verilator lint_off UNUSEDSIGNAL
  logic s2_valid;
  logic [AddrWidth-1:0] s2_addr;
  change_t s2_change;
  // verilator lint_on UNUSEDSIGNAL
  logic [63:0] drop_count;

  assign update_change = '{sent: update_sent, reason: update_reason, length: update_length};

  // Drop reason n lives in counter n + 1
  assign drop_index = 4'(s1_change.reason) + 4'(COUNTER_DROP_FIRST - 1);
  assign drop_count = s1_base[drop_index] + 64'd1;

  always_comb begin
    s1_next = s1_base;
    if (s1_change.sent) begin
      s1_next[COUNTER_PACKETS] = s1_base[COUNTER_PACKETS] + 64'd1;
      s1_next[COUNTER_BYTES]   = s1_base[COUNTER_BYTES] + 64'(s1_change.length);
    end else if (s1_change.reason != DROP_NONE) begin
      s1_next[drop_index] = drop_count;
    end
  end

  mcx_stats_rmw #(
      .DEPTH(DEPTH),
      .WIDTH(Width),
      .PAYLOAD_W($bits(change_t)),
      .CLEAR_ON_RESET(CLEAR_ON_RESET)
  ) u_rmw (
      .clk            (clk),
      .rst_n          (rst_n),
      .update_valid   (update_valid),
      .update_addr    (update_addr),
      .update_payload (update_change),
      .s1_base        (s1_base),
      .s1_payload     (s1_change),
      .s1_next        (s1_next),
      .s2_valid       (s2_valid),
      .s2_addr        (s2_addr),
      .s2_next        (s2_next),
      .s2_payload     (s2_change),
      .s2_final       (s2_next),
      .side_read_valid(side_read_valid),
      .side_read_ready(side_read_ready),
      .side_read_addr (side_read_addr),
      .side_resp_valid(side_resp_valid),
      .side_resp_data (side_resp_data),
      .load_valid     (load_valid),
      .load_ready     (load_ready),
      .load_addr      (load_addr),
      .load_data      (load_data),
      .cleared        (cleared)
  );

endmodule
