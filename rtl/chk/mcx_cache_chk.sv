// Context cache checker
module mcx_cache_chk
  import mcx_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             unpin_valid,
    input logic [PIN_W-1:0] unpin_pins,
    input logic             pin_add,
    input logic             pin_same_slot,
    input logic [MSHRS-1:0] mshr_valid,
    input sa_t  [MSHRS-1:0] mshr_sa,
    input logic             fill_write,
    input logic             fill_filling
);

  logic duplicate;

  // One register per SA
  always_comb begin
    duplicate = 1'b0;
    for (int a = 0; a < MSHRS; a++) begin
      for (int b = a + 1; b < MSHRS; b++) begin
        if (mshr_valid[a] && mshr_valid[b] && mshr_sa[a] == mshr_sa[b]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  a_one_mshr_per_sa :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate)
  else $error("two MSHRs hold one SA");

  a_pin_not_below_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      unpin_valid && !(pin_add && pin_same_slot) |-> unpin_pins != '0)
  else $error("unpin of a slot with no pins");

  a_fill_into_filling_line :
  assert property (@(posedge clk) disable iff (!rst_n) fill_write |-> fill_filling)
  else $error("fill completes into a line that is not being filled");

endmodule
