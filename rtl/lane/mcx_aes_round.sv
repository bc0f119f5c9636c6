// AES encryption round

module mcx_aes_round (
    input  logic [127:0] state_in,
    input  logic [127:0] round_key,
    input  logic         final_round,
    input  logic         bypass,
    output logic [127:0] state_out
);

  localparam int unsigned BLOCK_BYTES = 16;
  localparam int unsigned ROWS = 4;
  localparam int unsigned COLUMNS = 4;

  logic [BLOCK_BYTES-1:0][7:0] in_bytes;
  logic [BLOCK_BYTES-1:0][7:0] substituted;
  logic [BLOCK_BYTES-1:0][7:0] shifted;
  logic [BLOCK_BYTES-1:0][7:0] mixed;
  logic [BLOCK_BYTES-1:0][7:0] result;

  function automatic logic [7:0] xtime(input logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  // Number bytes from the most significant end, as FIPS-197 does
  for (genvar i = 0; i < BLOCK_BYTES; i++) begin : g_byte
    assign in_bytes[i] = state_in[127-8*i-:8];

    mcx_aes_sbox u_sbox (
        .byte_in (in_bytes[i]),
        .byte_out(substituted[i])
    );

    assign state_out[127-8*i-:8] = bypass ? in_bytes[i] : result[i] ^ round_key[127-8*i-:8];
  end

  // Shift rows and mix columns
  for (genvar c = 0; c < COLUMNS; c++) begin : g_column
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      assign shifted[r+ROWS*c] = substituted[r+ROWS*((c+r)%COLUMNS)];
    end

    assign mixed[ROWS*c] = xtime(
        shifted[ROWS*c]
    ) ^ xtime(
        shifted[ROWS*c+1]
    ) ^ shifted[ROWS*c+1] ^ shifted[ROWS*c+2] ^ shifted[ROWS*c+3];
    assign mixed[ROWS*c+1] = shifted[ROWS*c] ^ xtime(
        shifted[ROWS*c+1]
    ) ^ xtime(
        shifted[ROWS*c+2]
    ) ^ shifted[ROWS*c+2] ^ shifted[ROWS*c+3];
    assign mixed[ROWS*c+2] = shifted[ROWS*c] ^ shifted[ROWS*c+1] ^ xtime(
        shifted[ROWS*c+2]
    ) ^ xtime(
        shifted[ROWS*c+3]
    ) ^ shifted[ROWS*c+3];
    assign mixed[ROWS*c+3] = xtime(
        shifted[ROWS*c]
    ) ^ shifted[ROWS*c] ^ shifted[ROWS*c+1] ^ shifted[ROWS*c+2] ^ xtime(
        shifted[ROWS*c+3]
    );
  end

  assign result = final_round ? shifted : mixed;

endmodule
