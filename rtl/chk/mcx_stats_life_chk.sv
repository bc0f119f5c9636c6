// Outbound lifetime clear checker

module mcx_stats_life_chk
  import mcx_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        life_resp_valid,
    input logic        life_write_valid,
    input slot_t       life_write_slot,
    input life_count_t life_write_count,
    input logic        fill_go,
    input logic        clear_swap,
    input slot_t       clear_slot,
    input life_count_t clear_count,
    input slot_t       read_slot,
    input life_count_t read_count
);

  logic reset_seen = 1'b0;
  logic shadow_valid;
  slot_t shadow_slot;
  life_count_t shadow_count;
  logic shadow_live;
  slot_t live_slot;
  life_count_t live_count;

  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Track a swapped clear until dispatch writes its slot again
  assign shadow_live = clear_swap || shadow_valid;
  assign live_slot   = clear_swap ? clear_slot : shadow_slot;
  assign live_count  = clear_swap ? clear_count : shadow_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= 1'b0;
    end else if (fill_go || (life_write_valid && life_write_slot == live_slot)) begin
      shadow_valid <= 1'b0;
    end else if (clear_swap) begin
      shadow_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (clear_swap) begin
      shadow_slot  <= clear_slot;
      shadow_count <= clear_count;
    end
  end

  // Dispatch forwards its own last two writes, so a clear must not meet either of them
  a_clear_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      clear_swap |-> !(life_write_valid && life_write_slot == clear_slot) &&
      !($past(
      life_write_valid
  ) && $past(
      life_write_slot
  ) == clear_slot))
  else $error("lifetime clear swapped in beside a dispatch write of its slot");

  // Every read answered after the swap sees the cleared count
  a_clear_answered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      shadow_live && life_resp_valid && read_slot == live_slot &&
      !(life_write_valid && life_write_slot == live_slot) |-> read_count == live_count)
  else $error("lifetime read after a clear did not see the cleared count");

  // The first dispatch write after the swap charges at most one packet on the cleared count
  a_clear_charged :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      shadow_valid && life_write_valid && life_write_slot == shadow_slot |->
      life_write_count.packets <= shadow_count.packets + 64'd1)
  else $error("dispatch wrote a count read before the lifetime clear");

endmodule
