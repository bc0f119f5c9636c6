// Lane key slots

module mcx_key_slots #(
    parameter int unsigned KEY_SLOTS = 4,
    parameter int unsigned SLOT_W = $clog2(KEY_SLOTS),
    parameter int unsigned ROUND_KEYS = 15,
    parameter int unsigned H_POWERS = 4
) (
    input  logic                                         clk,
    input  logic                                         load_valid,
    input  logic [    SLOT_W-1:0]                        load_slot,
    input  logic                                         load_aes256,
    input  logic [ROUND_KEYS-1:0][         127:0]        load_round_keys,
    input  logic [  H_POWERS-1:0][         127:0]        load_h_powers,
    output logic [ KEY_SLOTS-1:0]                        slot_aes256,
    output logic [ KEY_SLOTS-1:0][ROUND_KEYS-1:0][127:0] slot_round_keys,
    output logic [ KEY_SLOTS-1:0][  H_POWERS-1:0][127:0] slot_h_powers
);

  // Key material is data, so the slots take no reset
  always_ff @(posedge clk) begin
    if (load_valid) begin
      slot_aes256[load_slot] <= load_aes256;
      slot_round_keys[load_slot] <= load_round_keys;
      slot_h_powers[load_slot] <= load_h_powers;
    end
  end

endmodule
