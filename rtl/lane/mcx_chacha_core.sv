// ChaCha20-Poly1305 lane core

module mcx_chacha_core
  import mcx_pkg::*;
  import mcx_chacha_pkg::*;
(
    input logic clk,
    input logic rst_n,

    mcx_core_job_if.sink    job,
    mcx_core_text_if.sink   text_in,
    mcx_core_text_if.source text_out,
    mcx_core_tag_if.source  tag
);

  localparam int unsigned BLOCK_BYTES = AES_BLOCK_W / 8;
  localparam int unsigned BYTES_W = 5;
  localparam int unsigned BLOCK_SHIFT = $clog2(BLOCK_BYTES);
  localparam int unsigned ROW_BYTES = CHACHA_BLOCK_W / 8;
  localparam int unsigned ROW_SHIFT = $clog2(ROW_BYTES);
  localparam int unsigned ROW_WORDS = CHACHA_BLOCK_W / AES_BLOCK_W;
  localparam int unsigned BLOCK_COUNT_W = PKT_LEN_W - 3;
  localparam int unsigned ROW_COUNT_W = PKT_LEN_W - ROW_SHIFT + 1;
  localparam int unsigned SIDE_W = 1 + BLOCK_COUNT_W;
  localparam int unsigned JOB_DEPTH = 16;
  localparam int unsigned JOB_W = $clog2(JOB_DEPTH);
  // A Poly1305 key waits here from block 0 until its job is hashed. Size the buffer for the
  // generator round trip at one short job every four cycles, with room for a few jobs without
  // text, because a deeper one lets block 0 of distant jobs delay the payload needed next.
  localparam int unsigned KEY_DEPTH = CHACHA_GEN_LATENCY / 4 + 4;
  localparam int unsigned KEYSTREAM_ROWS = CHACHA_KEYSTREAM_DEPTH / ROW_WORDS;
  localparam int unsigned URGENT_ROWS = (CHACHA_GEN_LATENCY + ROW_WORDS - 1) / ROW_WORDS + 1;
  localparam int unsigned TEXT_DEPTH = 32;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned POLY_KEY_W = 256;
  localparam int unsigned POLY_EXTRA_BLOCKS = 2;
  localparam int unsigned OUT_W = AES_BLOCK_W + BYTES_W + 1;

  typedef struct packed {
    logic                     encrypt;
    logic [BLOCK_COUNT_W-1:0] blocks;
    logic [BYTES_W-1:0]       last_bytes;
  } data_entry_t;

  // Job intake
  logic job_take;
  logic data_take;
  logic slot_free;
  logic feed_room;
  logic data_room;
  logic [BLOCK_COUNT_W-1:0] new_blocks;
  logic [ROW_COUNT_W-1:0] new_rows;
  data_entry_t new_data;

  // Generator
  logic gen_in_valid;
  logic gen_in_ready;
  logic [CHACHA_KEY_W-1:0] gen_in_key;
  logic [CHACHA_NONCE_W-1:0] gen_in_nonce;
  logic [CHACHA_COUNTER_W-1:0] gen_in_counter;
  logic [SIDE_W-1:0] gen_in_side;
  logic gen_out_valid;
  logic [CHACHA_BLOCK_W-1:0] gen_out_block;
  logic [SIDE_W-1:0] gen_out_side;
  logic gen_out_key;

  // Poly1305 key buffer, never full at a push because of the credits
  logic key_push;
  logic key_valid;
  logic key_ready;
  logic [POLY_KEY_W-1:0] poly_key;
  logic [BLOCK_COUNT_W-1:0] poly_key_blocks;
  logic key_taken;
  // verilator lint_off UNUSEDSIGNAL
  logic key_room;
  logic [$clog2(KEY_DEPTH+1)-1:0] key_count;
  // verilator lint_on UNUSEDSIGNAL

  // Keystream buffer
  logic row_push;
  logic keystream_valid;
  logic [AES_BLOCK_W-1:0] keystream;
  logic row_taken;
  // verilator lint_off UNUSEDSIGNAL
  logic row_room;
  logic [$clog2(KEYSTREAM_ROWS+1)-1:0] rows_held;
  // verilator lint_on UNUSEDSIGNAL

  // Data path
  data_entry_t data_table[JOB_DEPTH];
  logic [JOB_W:0] data_write_ptr;
  logic [JOB_W:0] data_ptr;
  data_entry_t data_job;
  logic data_pending;
  logic [BLOCK_COUNT_W-1:0] data_count;
  logic data_last;
  logic [BYTES_W-1:0] data_bytes;
  block_t data_mask;
  block_t data_masked;
  block_t data_result;
  logic in_fire;
  logic out_space;
  logic out_fifo_valid;
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  // verilator lint_on UNUSEDSIGNAL

  // Poly1305 feed
  logic text_room;
  logic msg_valid;
  logic msg_ready;
  block_t msg_block;
  logic msg_last;
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(TEXT_DEPTH+1)-1:0] text_held;
  // verilator lint_on UNUSEDSIGNAL

  // Tags
  logic poly_tag_valid;
  logic poly_tag_ready;
  block_t poly_tag;

  // Job intake

  assign job.ready = rst_n && slot_free && data_room && feed_room;
  assign job_take  = job.valid && job.ready;

  // Derive the block counts once, at entry
  always_comb begin
    new_blocks = BLOCK_COUNT_W'((PKT_LEN_W + 1)'(job.text_bytes) +
        (PKT_LEN_W + 1)'(BLOCK_BYTES - 1) >> BLOCK_SHIFT);
    new_rows = ROW_COUNT_W'((PKT_LEN_W + 1)'(job.text_bytes) + (PKT_LEN_W + 1)'(ROW_BYTES - 1) >>
        ROW_SHIFT);
    new_data.encrypt = job.encrypt;
    new_data.blocks = new_blocks;
    new_data.last_bytes = job.text_bytes[BLOCK_SHIFT-1:0] == '0 ? BYTES_W'(BLOCK_BYTES) :
        BYTES_W'(job.text_bytes[BLOCK_SHIFT-1:0]);
  end

  // Only jobs with text enter the data path, so a job without text costs it no cycle
  assign data_take = job_take && job.text_bytes != '0;

  always_ff @(posedge clk) begin
    if (data_take) begin
      data_table[data_write_ptr[JOB_W-1:0]] <= new_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_write_ptr <= '0;
    end else if (data_take) begin
      data_write_ptr <= data_write_ptr + 1'b1;
    end
  end

  assign data_room = data_write_ptr != {~data_ptr[JOB_W], data_ptr[JOB_W-1:0]};

  // Key slots and block issue
  mcx_chacha_slots #(
      .KEY_SLOTS    (CHACHA_KEY_SLOTS),
      .ROW_COUNT_W  (ROW_COUNT_W),
      .BLOCK_COUNT_W(BLOCK_COUNT_W),
      .KEY_DEPTH    (KEY_DEPTH),
      .ROW_DEPTH    (KEYSTREAM_ROWS),
      .URGENT_ROWS  (URGENT_ROWS)
  ) u_slots (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_take          (job_take),
      .slot_free         (slot_free),
      .job_key           (job.key),
      .job_nonce         (job.nonce),
      .job_rows          (new_rows),
      .job_message_blocks(new_blocks + BLOCK_COUNT_W'(POLY_EXTRA_BLOCKS)),
      .key_taken         (key_taken),
      .row_taken         (row_taken),
      .gen_valid         (gen_in_valid),
      .gen_ready         (gen_in_ready),
      .gen_key           (gen_in_key),
      .gen_nonce         (gen_in_nonce),
      .gen_counter       (gen_in_counter),
      .gen_side          (gen_in_side)
  );

  // Keystream generator
  mcx_chacha_gen #(
      .SIDE_W(SIDE_W)
  ) u_gen (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (gen_in_valid),
      .in_ready  (gen_in_ready),
      .in_key    (gen_in_key),
      .in_nonce  (gen_in_nonce),
      .in_counter(gen_in_counter),
      .in_side   (gen_in_side),
      .out_valid (gen_out_valid),
      .out_block (gen_out_block),
      .out_side  (gen_out_side)
  );

  assign gen_out_key = gen_out_side[SIDE_W-1];
  assign key_push = gen_out_valid && gen_out_key;
  assign row_push = gen_out_valid && !gen_out_key;

  // Poly1305 key buffer: r then s from the first 32 bytes of block 0
  mcx_fifo #(
      .WIDTH(POLY_KEY_W + BLOCK_COUNT_W),
      .DEPTH(KEY_DEPTH)
  ) u_key_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (key_push),
      .in_ready (key_room),
      .in_data  ({gen_out_block[CHACHA_BLOCK_W-1-:POLY_KEY_W], gen_out_side[BLOCK_COUNT_W-1:0]}),
      .out_valid(key_valid),
      .out_ready(key_ready),
      .out_data ({poly_key, poly_key_blocks}),
      .count    (key_count)
  );

  assign key_taken = key_valid && key_ready;

  // Keystream buffer
  mcx_chacha_stream #(
      .ROWS  (KEYSTREAM_ROWS),
      .WORD_W(AES_BLOCK_W)
  ) u_stream (
      .clk       (clk),
      .rst_n     (rst_n),
      .row_valid (row_push),
      .row_room  (row_room),
      .row_block (gen_out_block),
      .word_valid(keystream_valid),
      .word      (keystream),
      .word_take (in_fire),
      .word_last (data_last),
      .row_done  (row_taken),
      .rows_held (rows_held)
  );

  // Data path

  // The job length places the end of each text
  assign data_job = data_table[data_ptr[JOB_W-1:0]];
  assign data_pending = data_ptr != data_write_ptr;
  assign data_last = data_count + 1'b1 == data_job.blocks;
  assign data_bytes = data_last ? data_job.last_bytes : BYTES_W'(BLOCK_BYTES);
  assign data_mask = {AES_BLOCK_W{1'b1}} << (8 * (BLOCK_BYTES - int'(data_bytes)));
  assign data_masked = text_in.block & data_mask;
  assign data_result = (text_in.block ^ keystream) & data_mask;

  assign text_in.ready = rst_n && data_pending && keystream_valid && out_space && text_room;
  assign in_fire = text_in.valid && text_in.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_ptr   <= '0;
      data_count <= '0;
    end else if (in_fire && data_last) begin
      data_ptr   <= data_ptr + 1'b1;
      data_count <= '0;
    end else if (in_fire) begin
      data_count <= data_count + 1'b1;
    end
  end

  mcx_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_fire),
      .in_ready (out_space),
      .in_data  ({data_result, data_bytes, data_last}),
      .out_valid(out_fifo_valid),
      .out_ready(text_out.ready),
      .out_data ({text_out.block, text_out.bytes, text_out.last}),
      .count    (out_count)
  );

  assign text_out.valid = rst_n && out_fifo_valid;

  // Poly1305 message, over the output when encrypting and the input otherwise
  mcx_poly_feed #(
      .JOB_DEPTH (JOB_DEPTH),
      .TEXT_DEPTH(TEXT_DEPTH)
  ) u_feed (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_take      (job_take),
      .job_room      (feed_room),
      .job_aad       (job.aad),
      .job_aad_bytes (job.aad_bytes),
      .job_text_bytes(job.text_bytes),
      .text_valid    (in_fire),
      .text_room     (text_room),
      .text_block    (data_job.encrypt ? data_result : data_masked),
      .text_last     (data_last),
      .text_held     (text_held),
      .msg_valid     (msg_valid),
      .msg_ready     (msg_ready),
      .msg_block     (msg_block),
      .msg_last      (msg_last)
  );

  // Poly1305
  mcx_poly1305 #(
      .BLOCK_COUNT_W(BLOCK_COUNT_W)
  ) u_poly (
      .clk       (clk),
      .rst_n     (rst_n),
      .key_valid (rst_n && key_valid),
      .key_ready (key_ready),
      .key       (poly_key),
      .key_blocks(poly_key_blocks),
      .msg_valid (msg_valid),
      .msg_ready (msg_ready),
      .msg_block (msg_block),
      .msg_last  (msg_last),
      .tag_valid (poly_tag_valid),
      .tag_ready (poly_tag_ready),
      .tag       (poly_tag)
  );

  // Tags in job order
  assign tag.valid = poly_tag_valid;
  assign tag.tag = poly_tag;
  assign poly_tag_ready = tag.ready;

endmodule
