// Inbound lifetime charge at commit
module mcx_stats_life_in
  import mcx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     charge_valid,
    input slot_t    charge_slot,
    input tenant_t  charge_tenant,
    input pkt_len_t charge_length,

    // Limit events and expiry, two cycles after the charge
    output logic    soft_crossed,
    output logic    hard_crossed,
    output logic    crossed_stale,
    output slot_t   crossed_slot,
    output tenant_t crossed_tenant,
    output sa_t     crossed_sa,

    input  logic         side_read_valid,
    output logic         side_read_ready,
    input  slot_t        side_read_addr,
    output logic         side_resp_valid,
    output logic         side_resp_charged,
    output life_count_t  side_resp_count,
    input  logic         load_valid,
    output logic         load_ready,
    input  slot_t        load_addr,
    input  sa_t          load_sa,
    input  life_limits_t load_limits,
    input  life_count_t  load_count
);

  // The charged bit tells a write-back that this word, not the dispatch array, holds the count
  typedef struct packed {
    sa_t          sa;
    logic         charged;
    life_limits_t limits;
    life_count_t  count;
  } word_t;

  typedef struct packed {
    tenant_t  tenant;
    pkt_len_t length;
  } charge_t;

  // The word read back for a write-back and the charge fields each stage does not use
  // verilator lint_off UNUSEDSIGNAL
  word_t   side_word;
  charge_t s1_charge;
  charge_t s2_charge;
  logic    cleared;
  // verilator lint_on UNUSEDSIGNAL
  word_t   s1_base;
  word_t   s1_next;
  word_t   s2_next;
  word_t   s2_final;
  word_t   load_word;
  charge_t charge;
  logic    s2_valid;
  slot_t   s2_slot;
  logic    soft_reached;
  logic    hard_reached;

  // Registered load, so the fill's address and word reach the macro pins from flops
  logic    load_q_valid;
  logic    load_q_ready;
  slot_t   load_q_addr;
  word_t   load_q_word;
  logic    side_valid;
  logic    side_ready;

  assign charge = '{tenant: charge_tenant, length: charge_length};

  // Charge one packet and its length
  always_comb begin
    s1_next = s1_base;
    s1_next.charged = 1'b1;
    s1_next.count.bytes = s1_base.count.bytes + SEQ_W'(s1_charge.length);
    s1_next.count.packets = s1_base.count.packets + 64'd1;
  end

  // Compare with the limits, zero disables
  assign soft_reached =
      (s2_next.limits.bytes_soft != '0 && s2_next.count.bytes >= s2_next.limits.bytes_soft) ||
      (s2_next.limits.packets_soft != '0 && s2_next.count.packets >= s2_next.limits.packets_soft);
  assign hard_reached =
      (s2_next.limits.bytes_hard != '0 && s2_next.count.bytes >= s2_next.limits.bytes_hard) ||
      (s2_next.limits.packets_hard != '0 && s2_next.count.packets >= s2_next.limits.packets_hard);

  always_comb begin
    s2_final = s2_next;
    s2_final.count.soft_raised = s2_next.count.soft_raised || soft_reached;
    s2_final.count.hard_expired = s2_next.count.hard_expired || hard_reached;
  end

  assign soft_crossed = s2_valid && soft_reached && !s2_next.count.soft_raised;
  assign hard_crossed = s2_valid && hard_reached && !s2_next.count.hard_expired;
  assign crossed_slot = s2_slot;
  assign crossed_tenant = s2_charge.tenant;
  assign crossed_sa = s2_next.sa;

  // A charge that writes before a load of its slot counts against the word that the load replaces
  assign crossed_stale = (load_valid && load_ready && load_addr == s2_slot) ||
      (load_q_valid && load_q_addr == s2_slot);

  // Loads start uncharged
  assign load_word = '{sa: load_sa, charged: 1'b0, limits: load_limits, count: load_count};

  mcx_reg_slice #(
      .WIDTH($bits(slot_t) + $bits(word_t))
  ) u_load_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load_valid),
      .in_ready (load_ready),
      .in_data  ({load_addr, load_word}),
      .out_valid(load_q_valid),
      .out_ready(load_q_ready),
      .out_data ({load_q_addr, load_q_word})
  );

  // Hold write-back reads while a load waits in the slice, so a read never misses a fill
  assign side_valid = side_read_valid && !load_q_valid;
  assign side_read_ready = side_ready && !load_q_valid;

  assign side_resp_charged = side_word.charged;
  assign side_resp_count = side_word.count;

  mcx_stats_rmw #(
      .DEPTH(SLOTS),
      .WIDTH($bits(word_t)),
      .PAYLOAD_W($bits(charge_t))
  ) u_rmw (
      .clk            (clk),
      .rst_n          (rst_n),
      .update_valid   (charge_valid),
      .update_addr    (charge_slot),
      .update_payload (charge),
      .s1_base        (s1_base),
      .s1_payload     (s1_charge),
      .s1_next        (s1_next),
      .s2_valid       (s2_valid),
      .s2_addr        (s2_slot),
      .s2_next        (s2_next),
      .s2_payload     (s2_charge),
      .s2_final       (s2_final),
      .side_read_valid(side_valid),
      .side_read_ready(side_ready),
      .side_read_addr (side_read_addr),
      .side_resp_valid(side_resp_valid),
      .side_resp_data (side_word),
      .load_valid     (load_q_valid),
      .load_ready     (load_q_ready),
      .load_addr      (load_q_addr),
      .load_data      (load_q_word),
      .cleared        (cleared)
  );

endmodule
