// Held and tail cells of one finish bank

module mcx_esp_finish_bank
  import mcx_pkg::*;
#(
    localparam int unsigned Slots      = 4,
    localparam int unsigned SlotWidth  = $clog2(Slots),
    localparam int unsigned IndexWidth = PAGE_COUNT_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Empty the bank before the run side fills it again
    input logic clear,

    // Completed cell from the run side
    input logic                   fill_valid,
    input logic  [ SlotWidth-1:0] fill_slot,
    input logic  [    CELL_W-1:0] fill_data,
    input page_t                  fill_page,
    input logic  [IndexWidth-1:0] fill_index,

    // Empty cell that the ICV runs into
    input logic                   fresh_valid,
    input logic  [ SlotWidth-1:0] fresh_slot,
    input page_t                  fresh_page,
    input logic  [IndexWidth-1:0] fresh_index,

    // Page of the empty cell, when it arrives later
    input logic                  page_fix_valid,
    input logic  [SlotWidth-1:0] page_fix_slot,
    input page_t                 page_fix,

    // Patched cells and cells written out by the finish side
    input logic                             patch_valid,
    input logic [    Slots-1:0][CELL_W-1:0] patch_data,
    input logic                             pop_valid,
    input logic [SlotWidth-1:0]             pop_slot,

    output logic  [Slots-1:0]                 slot_valid,
    output logic  [Slots-1:0][    CELL_W-1:0] slot_data,
    output page_t [Slots-1:0]                 slot_page,
    output logic  [Slots-1:0][IndexWidth-1:0] slot_index
);

  // Apply in order: clear, fill, fresh cell, page, patch, pop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
    end else begin
      if (clear) slot_valid <= '0;
      if (fill_valid) begin
        slot_valid[fill_slot] <= 1'b1;
        slot_data[fill_slot]  <= fill_data;
        slot_page[fill_slot]  <= fill_page;
        slot_index[fill_slot] <= fill_index;
      end
      if (fresh_valid) begin
        slot_valid[fresh_slot] <= 1'b1;
        slot_data[fresh_slot]  <= '0;
        slot_page[fresh_slot]  <= fresh_page;
        slot_index[fresh_slot] <= fresh_index;
      end
      if (page_fix_valid) slot_page[page_fix_slot] <= page_fix;
      if (patch_valid) slot_data <= patch_data;
      if (pop_valid) slot_valid[pop_slot] <= 1'b0;
    end
  end

endmodule
