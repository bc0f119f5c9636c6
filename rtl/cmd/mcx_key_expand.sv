// AES key schedule

module mcx_key_expand #(
    parameter int unsigned ROUND_KEYS = 15
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic                         aes256,
    input  logic [         255:0]        key,
    output logic                         busy,
    output logic                         done,
    output logic [ROUND_KEYS-1:0][127:0] round_keys
);

  localparam int unsigned ROUNDS_128 = 10;
  localparam int unsigned ROUNDS_256 = ROUND_KEYS - 1;
  localparam int unsigned ROUND_W = $clog2(ROUND_KEYS);
  localparam int unsigned WORDS = 4;

  logic                     aes256_q;
  logic [ROUND_W-1:0]       round;
  logic [        7:0]       rcon;
  logic [      127:0]       previous;
  logic [      127:0]       before_previous;
  logic [      127:0]       base;
  logic [       31:0]       last_word;
  logic [       31:0]       sub_in;
  logic [       31:0]       sub_out;
  logic                     use_rcon;
  logic [       31:0]       temp;
  logic [  WORDS-1:0][31:0] next_words;
  logic                     last_round;

  function automatic logic [7:0] xtime(input logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  // AES-256 builds odd round keys from SubWord alone, without rotation or round constant
  assign use_rcon = !aes256_q || !round[0];
  assign base = aes256_q ? before_previous : previous;
  assign last_word = previous[31:0];
  assign sub_in = use_rcon ? {last_word[23:0], last_word[31:24]} : last_word;

  for (genvar i = 0; i < 4; i++) begin : g_sub_word
    mcx_aes_sbox u_sbox (
        .byte_in (sub_in[8*i+:8]),
        .byte_out(sub_out[8*i+:8])
    );
  end

  assign temp = sub_out ^ (use_rcon ? {rcon, 24'h000000} : 32'h00000000);

  always_comb begin
    next_words[WORDS-1] = base[127:96] ^ temp;
    for (int w = WORDS - 2; w >= 0; w--) begin
      next_words[w] = base[32*w+:32] ^ next_words[w+1];
    end
  end

  assign last_round = int'(round) == (aes256_q ? ROUNDS_256 : ROUNDS_128);

  // Restart on every start, even while busy. A command that fails at its lock completes before
  // its schedule ends, and the next command's keys must replace that schedule, not follow it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= busy && last_round && !start;
      if (start) begin
        busy <= 1'b1;
      end else if (last_round) begin
        busy <= 1'b0;
      end
    end
  end

  // One round key per cycle
  always_ff @(posedge clk) begin
    if (start) begin
      aes256_q <= aes256;
      rcon <= 8'h01;
      round_keys <= '0;
      round_keys[0] <= key[255:128];
      if (aes256) begin
        round_keys[1] <= key[127:0];
        before_previous <= key[255:128];
        previous <= key[127:0];
        round <= ROUND_W'(2);
      end else begin
        previous <= key[255:128];
        round <= ROUND_W'(1);
      end
    end else if (busy) begin
      round_keys[round] <= next_words;
      before_previous <= previous;
      previous <= next_words;
      round <= round + 1'b1;
      if (use_rcon) begin
        rcon <= xtime(rcon);
      end
    end
  end

endmodule
