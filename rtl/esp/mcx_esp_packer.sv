// Byte packer into 16-byte blocks

module mcx_esp_packer #(
    localparam int unsigned BlockBytes = 16,
    localparam int unsigned CountWidth = $clog2(BlockBytes + 1)
) (
    input logic clk,
    input logic rst_n,

    // Chunks of 0 to 16 bytes from byte 0 up
    input  logic                    in_valid,
    output logic                    in_ready,
    input  logic [BlockBytes*8-1:0] in_data,
    input  logic [  CountWidth-1:0] in_bytes,
    input  logic                    in_last,

    // Full blocks, then the remainder at the last chunk
    output logic                    out_valid,
    input  logic                    out_ready,
    output logic [BlockBytes*8-1:0] out_data,
    output logic [  CountWidth-1:0] out_bytes,
    output logic                    out_last
);

  localparam int unsigned FILL_W = $clog2(2 * BlockBytes);

  logic [2*BlockBytes*8-1:0] held;
  logic [FILL_W-1:0] fill;
  logic flush;
  logic out_fire;
  logic in_fire;
  logic [2*BlockBytes*8-1:0] base;
  logic [FILL_W-1:0] base_fill;
  logic [BlockBytes*8-1:0] masked;

  assign out_valid = rst_n && (fill >= FILL_W'(BlockBytes) || (flush && fill != '0));
  assign out_data = held[BlockBytes*8-1:0];
  assign out_bytes = fill >= FILL_W'(BlockBytes) ? CountWidth'(BlockBytes) : CountWidth'(fill);
  assign out_last = flush && fill <= FILL_W'(BlockBytes);
  assign out_fire = out_valid && out_ready;

  // Accept while a block of room is left after this cycle's output
  assign in_ready = rst_n && !flush && (fill < FILL_W'(BlockBytes) || out_fire);
  assign in_fire = in_valid && in_ready;

  // Clear the bytes above the fill, so stale data never merges into a new chunk
  assign base_fill = out_fire ? fill - FILL_W'(out_bytes) : fill;
  assign base = (out_fire ? held >> (BlockBytes * 8) : held) &
      ~({2 * BlockBytes * 8{1'b1}} << (8 * base_fill));
  assign masked = in_data & ~({BlockBytes * 8{1'b1}} << (8 * in_bytes));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill  <= '0;
      flush <= 1'b0;
    end else begin
      fill  <= base_fill + (in_fire ? FILL_W'(in_bytes) : '0);
      flush <= in_fire ? in_last : flush && !(out_fire && out_last);
    end
  end

  always_ff @(posedge clk) begin
    if (out_fire || in_fire) begin
      held <= in_fire ? base | ({{BlockBytes * 8{1'b0}}, masked} << (8 * base_fill)) : base;
    end
  end

endmodule
