// ChaCha20 keystream buffer

module mcx_chacha_stream
  import mcx_chacha_pkg::*;
#(
    parameter int unsigned ROWS = 24,
    parameter int unsigned WORD_W = 128,
    localparam int unsigned CountWidth = $clog2(ROWS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Generator blocks, each one row of entries, admitted by the issue credits
    input  logic                      row_valid,
    output logic                      row_room,
    input  logic [CHACHA_BLOCK_W-1:0] row_block,

    // Entries, one a cycle, and the end of a job's text
    output logic                  word_valid,
    output logic [    WORD_W-1:0] word,
    input  logic                  word_take,
    input  logic                  word_last,
    output logic                  row_done,
    output logic [CountWidth-1:0] rows_held
);

  localparam int unsigned RowWords = CHACHA_BLOCK_W / WORD_W;
  localparam int unsigned WordIndexWidth = RowWords > 1 ? $clog2(RowWords) : 1;
  localparam logic [WordIndexWidth-1:0] LastWord = WordIndexWidth'(RowWords - 1);

  logic [CHACHA_BLOCK_W-1:0] head_row;
  logic [WordIndexWidth-1:0] word_index;

  mcx_fifo #(
      .WIDTH(CHACHA_BLOCK_W),
      .DEPTH(ROWS)
  ) u_rows (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row_valid),
      .in_ready (row_room),
      .in_data  (row_block),
      .out_valid(word_valid),
      .out_ready(row_done),
      .out_data (head_row),
      .count    (rows_held)
  );

  // Select the entry, keystream byte 0 at the top of the row
  always_comb begin
    word = head_row[CHACHA_BLOCK_W-1-:WORD_W];
    for (int unsigned w = 1; w < RowWords; w++) begin
      if (word_index == WordIndexWidth'(w)) word = head_row[CHACHA_BLOCK_W-1-WORD_W*w-:WORD_W];
    end
  end

  // Drop the rest of a row past the end of the text, because the next job starts a row of its own
  assign row_done = word_take && (word_index == LastWord || word_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_index <= '0;
    end else if (row_done) begin
      word_index <= '0;
    end else if (word_take) begin
      word_index <= word_index + 1'b1;
    end
  end

endmodule
