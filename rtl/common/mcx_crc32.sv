// CRC-32 over a fixed-width word
module mcx_crc32 #(
    parameter int unsigned WIDTH = 40,
    parameter logic [31:0] POLY = 32'hEDB8_8320
) (
    input  logic [WIDTH-1:0] data,
    output logic [     31:0] crc
);

  // Reflected CRC with data bit 0 first, so a word of whole bytes gives the byte-wise result for
  // the bytes taken from bits 7:0 upward. The loop unrolls into an xor tree of constant shape.
  always_comb begin
    logic [31:0] state;
    state = '1;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      state = (state >> 1) ^ ((state[0] ^ data[bit_index]) ? POLY : 32'd0);
    end
    crc = ~state;
  end

endmodule
