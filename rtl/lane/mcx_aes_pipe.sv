// AES counter-mode pipeline

module mcx_aes_pipe #(
    parameter int unsigned KEY_SLOTS = 4,
    parameter int unsigned SLOT_W = $clog2(KEY_SLOTS),
    parameter int unsigned BLOCKS = 1,
    parameter int unsigned SIDE_W = 8,
    parameter int unsigned ROUND_KEYS = 15
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic [   BLOCKS-1:0]                        in_valid,
    input  logic [   BLOCKS-1:0][         127:0]        in_block,
    input  logic [   SLOT_W-1:0]                        in_slot,
    input  logic [   SIDE_W-1:0]                        in_side,
    input  logic [KEY_SLOTS-1:0]                        slot_aes256,
    input  logic [KEY_SLOTS-1:0][ROUND_KEYS-1:0][127:0] slot_round_keys,
    output logic [   BLOCKS-1:0]                        out_valid,
    output logic [   BLOCKS-1:0][         127:0]        out_block,
    output logic [   SIDE_W-1:0]                        out_side
);

  localparam int unsigned ROUNDS_128 = 10;
  localparam int unsigned ROUNDS_256 = ROUND_KEYS - 1;

  logic [  ROUNDS_256:0][BLOCKS-1:0]        stage_valid;
  logic [  ROUNDS_256:0][BLOCKS-1:0][127:0] stage_state;
  logic [ROUNDS_256-1:0][SLOT_W-1:0]        stage_slot;
  logic [ROUNDS_256-1:0]                    stage_aes256;
  logic [  ROUNDS_256:0][SIDE_W-1:0]        stage_side;

  // Initial key addition

  // Blocks that enter together must share one key slot and one side word, so each stage selects
  // its round key once for all of them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid[0] <= '0;
    end else begin
      stage_valid[0] <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid != '0) begin
      stage_slot[0]   <= in_slot;
      stage_aes256[0] <= slot_aes256[in_slot];
      stage_side[0]   <= in_side;
    end
  end

  for (genvar b = 0; b < BLOCKS; b++) begin : g_first
    always_ff @(posedge clk) begin
      if (in_valid[b]) begin
        stage_state[0][b] <= in_block[b] ^ slot_round_keys[in_slot][0];
      end
    end
  end

  // One round per stage. AES-128 blocks finish at round 10 and pass the last four stages unchanged,
  // so both key sizes leave in issue order with the same latency.
  for (genvar r = 1; r <= ROUNDS_256; r++) begin : g_stage
    logic [127:0] round_key;
    logic         final_round;
    logic         bypass;

    assign round_key = slot_round_keys[stage_slot[r-1]][r];
    assign final_round = stage_aes256[r-1] ? r == ROUNDS_256 : r == ROUNDS_128;
    assign bypass = !stage_aes256[r-1] && r > ROUNDS_128;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_valid[r] <= '0;
      end else begin
        stage_valid[r] <= stage_valid[r-1];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[r-1] != '0) begin
        stage_side[r] <= stage_side[r-1];
      end
    end

    for (genvar b = 0; b < BLOCKS; b++) begin : g_block
      logic [127:0] round_out;

      mcx_aes_round u_round (
          .state_in   (stage_state[r-1][b]),
          .round_key  (round_key),
          .final_round(final_round),
          .bypass     (bypass),
          .state_out  (round_out)
      );

      always_ff @(posedge clk) begin
        if (stage_valid[r-1][b]) begin
          stage_state[r][b] <= round_out;
        end
      end
    end

    // The last stage needs no key tag
    if (r < ROUNDS_256) begin : g_key_tag
      always_ff @(posedge clk) begin
        if (stage_valid[r-1] != '0) begin
          stage_slot[r]   <= stage_slot[r-1];
          stage_aes256[r] <= stage_aes256[r-1];
        end
      end
    end
  end

  assign out_valid = stage_valid[ROUNDS_256];
  assign out_block = stage_state[ROUNDS_256];
  assign out_side  = stage_side[ROUNDS_256];

endmodule
