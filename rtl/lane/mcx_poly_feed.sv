// Poly1305 message framing

module mcx_poly_feed
  import mcx_pkg::*;
#(
    parameter  int unsigned JOB_DEPTH  = 16,
    parameter  int unsigned TEXT_DEPTH = 32,
    localparam int unsigned CountWidth = $clog2(TEXT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Jobs
    input  logic           job_take,
    output logic           job_room,
    input  block_t         job_aad,
    input  logic     [4:0] job_aad_bytes,
    input  pkt_len_t       job_text_bytes,

    // Ciphertext blocks, zero past the end of the text
    input  logic                    text_valid,
    output logic                    text_room,
    input  block_t                  text_block,
    input  logic                    text_last,
    output logic   [CountWidth-1:0] text_held,

    // Poly1305 message blocks
    output logic   msg_valid,
    input  logic   msg_ready,
    output block_t msg_block,
    output logic   msg_last
);

  localparam int unsigned BLOCK_BYTES = AES_BLOCK_W / 8;
  localparam int unsigned JOB_W = $clog2(JOB_DEPTH);
  localparam int unsigned LENGTH_BYTES = 8;

  typedef enum logic [1:0] {
    FEED_AAD,
    FEED_TEXT,
    FEED_LENGTHS
  } feed_phase_e;

  typedef struct packed {
    logic [4:0] aad_bytes;
    pkt_len_t   text_bytes;
  } length_entry_t;

  // Job table
  block_t aad_table[JOB_DEPTH];
  length_entry_t length_table[JOB_DEPTH];
  block_t new_aad;
  logic [JOB_W:0] write_ptr;
  logic [JOB_W:0] read_ptr;
  logic job_pending;
  block_t feed_aad;
  length_entry_t feed_lengths;

  // Ciphertext FIFO
  logic text_out_valid;
  logic text_pop;
  block_t text_out_block;
  logic text_out_last;
  logic text_bypass;
  logic text_push;

  // Sequencer
  feed_phase_e phase;
  logic seq_valid;
  logic seq_ready;
  block_t seq_block;
  logic seq_last;
  logic seq_take;
  block_t lengths_block;
  logic slice_valid;

  // Job intake, AAD bytes past its length cleared
  always_comb begin
    for (int i = 0; i < BLOCK_BYTES; i++) begin
      new_aad[AES_BLOCK_W-1-8*i-:8] = i < int'(job_aad_bytes) ? job_aad[AES_BLOCK_W-1-8*i-:8] : 8'h00;
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      aad_table[write_ptr[JOB_W-1:0]] <= new_aad;
      length_table[write_ptr[JOB_W-1:0]] <= '{
          aad_bytes: job_aad_bytes,
          text_bytes: job_text_bytes
      };
    end
  end

  assign job_room = write_ptr != {~read_ptr[JOB_W], read_ptr[JOB_W-1:0]};
  assign job_pending = write_ptr != read_ptr;
  assign feed_aad = aad_table[read_ptr[JOB_W-1:0]];
  assign feed_lengths = length_table[read_ptr[JOB_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
    end else if (job_take) begin
      write_ptr <= write_ptr + 1'b1;
    end
  end

  // Ciphertext FIFO
  mcx_fifo #(
      .WIDTH(AES_BLOCK_W + 1),
      .DEPTH(TEXT_DEPTH)
  ) u_text_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (text_push),
      .in_ready (text_room),
      .in_data  ({text_block, text_last}),
      .out_valid(text_out_valid),
      .out_ready(text_pop),
      .out_data ({text_out_block, text_out_last}),
      .count    (text_held)
  );

  // Lengths block: le64 of the AAD bytes, then le64 of the text bytes
  always_comb begin
    logic [LENGTH_BYTES*8-1:0] aad_length;
    logic [LENGTH_BYTES*8-1:0] text_length;
    aad_length  = (LENGTH_BYTES * 8)'(feed_lengths.aad_bytes);
    text_length = (LENGTH_BYTES * 8)'(feed_lengths.text_bytes);
    for (int i = 0; i < LENGTH_BYTES; i++) begin
      lengths_block[AES_BLOCK_W-1-8*i-:8] = aad_length[8*i+:8];
      lengths_block[AES_BLOCK_W-1-8*(LENGTH_BYTES+i)-:8] = text_length[8*i+:8];
    end
  end

  // Sequence each job: the AAD block, its ciphertext, then the lengths
  always_comb begin
    seq_valid = 1'b0;
    seq_block = feed_aad;
    seq_last  = 1'b0;
    unique case (phase)
      FEED_AAD: begin
        seq_valid = job_pending;
      end
      FEED_TEXT: begin
        seq_valid = text_out_valid || text_valid;
        seq_block = text_out_valid ? text_out_block : text_block;
      end
      FEED_LENGTHS: begin
        seq_valid = 1'b1;
        seq_block = lengths_block;
        seq_last  = 1'b1;
      end
      default: ;
    endcase
  end

  assign seq_take = seq_valid && seq_ready;
  assign text_pop = seq_take && phase == FEED_TEXT && text_out_valid;

  // Pass a block by the empty FIFO when the message takes it at once, which brings the tag of a
  // short job a cycle closer
  assign text_bypass = phase == FEED_TEXT && !text_out_valid && seq_ready;
  assign text_push = text_valid && !text_bypass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= FEED_AAD;
      read_ptr <= '0;
    end else if (seq_take) begin
      unique case (phase)
        FEED_AAD: phase <= feed_lengths.text_bytes == '0 ? FEED_LENGTHS : FEED_TEXT;
        FEED_TEXT: begin
          if (text_out_valid ? text_out_last : text_last) phase <= FEED_LENGTHS;
        end
        FEED_LENGTHS: begin
          phase <= FEED_AAD;
          read_ptr <= read_ptr + 1'b1;
        end
        default:  phase <= FEED_AAD;
      endcase
    end
  end

  // Register the message, so msg_ready reaches only the slice
  mcx_reg_slice #(
      .WIDTH(AES_BLOCK_W + 1)
  ) u_msg_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seq_valid),
      .in_ready (seq_ready),
      .in_data  ({seq_block, seq_last}),
      .out_valid(slice_valid),
      .out_ready(msg_ready),
      .out_data ({msg_block, msg_last})
  );

  assign msg_valid = rst_n && slice_valid;

endmodule
