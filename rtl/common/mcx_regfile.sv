// Flop register file, several reads and writes a cycle
module mcx_regfile #(
    parameter int unsigned DEPTH = 1056,
    parameter int unsigned WIDTH = 10,
    parameter int unsigned ROW_WORDS = 8,
    parameter int unsigned READS = 3,
    parameter int unsigned WRITES = 2,
    localparam int unsigned AddrWidth = DEPTH > 1 ? $clog2(DEPTH) : 1,
    localparam int unsigned Rows = (DEPTH + ROW_WORDS - 1) / ROW_WORDS,
    localparam int unsigned RowAddrWidth = Rows > 1 ? $clog2(Rows) : 1
) (
    input logic clk,
    input logic rst_n,

    // Row read, ROW_WORDS words from word row_addr * ROW_WORDS on
    input  logic [RowAddrWidth-1:0]            row_addr,
    output logic [   ROW_WORDS-1:0][WIDTH-1:0] row_data,

    // Word reads
    input  logic [READS-1:0][AddrWidth-1:0] read_addr,
    output logic [READS-1:0][    WIDTH-1:0] read_data,

    // Word writes, where the higher port wins on a shared address
    input logic [WRITES-1:0]                write_en,
    input logic [WRITES-1:0][AddrWidth-1:0] write_addr,
    input logic [WRITES-1:0][    WIDTH-1:0] write_data
);

  // Each word is a register of its own and the reads are multiplexers, so synthesis does not
  // take the file for a memory. Every word resets to zero, and the words past the end read as
  // zero, so no address can read past the vector.
  localparam int unsigned Span = 2 ** AddrWidth > 2 ** RowAddrWidth * ROW_WORDS ?
      2 ** AddrWidth : 2 ** RowAddrWidth * ROW_WORDS;
  localparam int unsigned SpanWidth = Span > 1 ? $clog2(Span) : 1;

  logic [Span-1:0][WIDTH-1:0] words;

  // Write each word from the last port that hits it
  for (genvar i = 0; i < Span; i++) begin : g_word
    if (i < DEPTH) begin : g_stored
      logic [WIDTH-1:0] stored;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          stored <= '0;
        end else begin
          for (int p = 0; p < WRITES; p++) begin
            if (write_en[p] && write_addr[p] == AddrWidth'(i)) begin
              stored <= write_data[p];
            end
          end
        end
      end

      assign words[i] = stored;
    end else begin : g_past_end
      assign words[i] = '0;
    end
  end

  // Reads
  always_comb begin
    for (int p = 0; p < READS; p++) begin
      read_data[p] = words[SpanWidth'(read_addr[p])];
    end
    for (int w = 0; w < ROW_WORDS; w++) begin
      row_data[w] = words[SpanWidth'(row_addr)*SpanWidth'(ROW_WORDS)+SpanWidth'(w)];
    end
  end

endmodule
