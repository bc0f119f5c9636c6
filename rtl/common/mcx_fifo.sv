// Flop FIFO
module mcx_fifo
  import mcx_ram_macro_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [     WIDTH-1:0] in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [     WIDTH-1:0] out_data,
    output logic [CountWidth-1:0] count
);

  localparam int unsigned PointerWidth = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam logic [PointerWidth-1:0] LastSlot = PointerWidth'(DEPTH - 1);
  localparam int unsigned SliceWidth = FlopBitsMax / DEPTH > 0 ? FlopBitsMax / DEPTH : 1;
  localparam int unsigned Slices = ceil_div(WIDTH, SliceWidth);

  logic [PointerWidth-1:0] write_pointer;
  logic [PointerWidth-1:0] read_pointer;
  logic push;
  logic pop;

  // Handshakes
  assign in_ready = count != CountWidth'(DEPTH);
  assign out_valid = count != '0;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer <= '0;
      count <= '0;
    end else begin
      if (push) begin
        write_pointer <= write_pointer == LastSlot ? '0 : write_pointer + 1'b1;
      end
      if (pop) begin
        read_pointer <= read_pointer == LastSlot ? '0 : read_pointer + 1'b1;
      end
      count <= count + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // Storage in column slices that share the pointers, so that a wide FIFO keeps every array
  // under the flop array limit
  for (genvar s = 0; s < Slices; s++) begin : g_slice
    localparam int unsigned Low = s * SliceWidth;
    localparam int unsigned Width = WIDTH - Low < SliceWidth ? WIDTH - Low : SliceWidth;

    logic [Width-1:0] slots[DEPTH];

    always_ff @(posedge clk) begin
      if (push) begin
        slots[write_pointer] <= in_data[Low+:Width];
      end
    end

    assign out_data[Low+:Width] = slots[read_pointer];
  end

endmodule
