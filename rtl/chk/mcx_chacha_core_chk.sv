// Checkers on the lane ChaCha20-Poly1305 core

module mcx_chacha_core_chk #(
    parameter int unsigned TEXT_BYTES_W = 14,
    parameter int unsigned GEN_W = 256 + 96 + 32 + 12
) (
    input logic clk,
    input logic rst_n,

    input logic                    job_valid,
    input logic                    job_ready,
    input logic                    job_encrypt,
    input logic [            95:0] job_nonce,
    input logic [           127:0] job_aad,
    input logic [             4:0] job_aad_bytes,
    input logic [TEXT_BYTES_W-1:0] job_text_bytes,
    input logic [           255:0] job_key,

    input logic         in_valid,
    input logic         in_ready,
    input logic [127:0] in_block,
    input logic [  4:0] in_bytes,
    input logic         in_last,

    input logic         out_valid,
    input logic         out_ready,
    input logic [127:0] out_block,
    input logic [  4:0] out_bytes,
    input logic         out_last,

    input logic         tag_valid,
    input logic         tag_ready,
    input logic [127:0] tag_value,

    input logic             gen_valid,
    input logic             gen_ready,
    input logic [GEN_W-1:0] gen_request,

    input logic       data_last,
    input logic [4:0] data_bytes,
    input logic       key_push,
    input logic       key_room,
    input logic       row_push,
    input logic       row_room,
    input logic       msg_valid,
    input logic       msg_ready,
    input logic       msg_last
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam int unsigned BLOCK_BYTES = 16;
  localparam int unsigned COUNT_W = 32;

  logic [COUNT_W-1:0] jobs_in;
  logic [COUNT_W-1:0] tags_out;
  logic [COUNT_W-1:0] blocks_in;
  logic [COUNT_W-1:0] blocks_out;
  logic [COUNT_W-1:0] messages_ended;

  function automatic logic [127:0] tail_mask(input logic [4:0] bytes);
    return ~({128{1'b1}} << (8 * (BLOCK_BYTES - int'(bytes))));
  endfunction

  // Handshakes
  mcx_valid_ready_chk #(
      .WIDTH(1 + 96 + 128 + 5 + TEXT_BYTES_W + 256)
  ) u_job_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (job_valid),
      .ready  (job_ready),
      .payload({job_encrypt, job_nonce, job_aad, job_aad_bytes, job_text_bytes, job_key})
  );

  mcx_valid_ready_chk #(
      .WIDTH(128 + 5 + 1)
  ) u_in_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (in_valid),
      .ready  (in_ready),
      .payload({in_block, in_bytes, in_last})
  );

  mcx_valid_ready_chk #(
      .WIDTH(128 + 5 + 1)
  ) u_out_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (out_valid),
      .ready  (out_ready),
      .payload({out_block, out_bytes, out_last})
  );

  mcx_valid_ready_chk #(
      .WIDTH(128)
  ) u_tag_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (tag_valid),
      .ready  (tag_ready),
      .payload(tag_value)
  );

  mcx_valid_ready_chk #(
      .WIDTH(GEN_W)
  ) u_gen_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (gen_valid),
      .ready  (gen_ready),
      .payload(gen_request)
  );

  // Ports in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !job_ready && !in_ready && !out_valid && !tag_valid && !gen_valid)
  else $error("a port offers a transfer in reset");

  // Jobs and text in
  a_aad_length :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      job_valid |-> int'(job_aad_bytes) <= BLOCK_BYTES)
  else $error("AAD of %0d bytes", job_aad_bytes);

  a_text_end :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      in_valid && in_ready |-> in_last == data_last && (!in_last || in_bytes == data_bytes))
  else $error("text end (last %0b, %0d bytes) disagrees with the job length", in_last, in_bytes);

  // Text out
  a_out_bytes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid |-> out_bytes != '0 && int'(out_bytes) <= BLOCK_BYTES &&
      (out_last || int'(out_bytes) == BLOCK_BYTES))
  else $error("bad output byte count %0d", out_bytes);

  a_out_tail_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid |-> (out_block & tail_mask(
      out_bytes
  )) == '0)
  else $error("output bytes past the count are not zero");

  // Generator output lands only where issue reserved room
  a_key_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) key_push |-> key_room)
  else $error("Poly1305 key pushed into a full buffer");

  a_row_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) row_push |-> row_room)
  else $error("keystream row pushed into a full buffer");

  // Count jobs, blocks, messages and tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_in <= '0;
      tags_out <= '0;
      blocks_in <= '0;
      blocks_out <= '0;
      messages_ended <= '0;
    end else begin
      jobs_in <= jobs_in + COUNT_W'(job_valid && job_ready);
      tags_out <= tags_out + COUNT_W'(tag_valid && tag_ready);
      blocks_in <= blocks_in + COUNT_W'(in_valid && in_ready);
      blocks_out <= blocks_out + COUNT_W'(out_valid && out_ready);
      messages_ended <= messages_ended + COUNT_W'(msg_valid && msg_ready && msg_last);
    end
  end

  a_text_out_follows_in :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      out_valid |-> blocks_out < blocks_in)
  else $error("text block out with none in");

  a_message_per_job :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      msg_valid && msg_last |-> messages_ended < jobs_in)
  else $error("Poly1305 message ended for a job never taken");

  a_tag_per_message :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tag_valid |-> tags_out < messages_ended)
  else $error("tag out before its message ended");

endmodule

bind mcx_chacha_core mcx_chacha_core_chk #(
    .TEXT_BYTES_W(PKT_LEN_W),
    .GEN_W       (CHACHA_KEY_W + CHACHA_NONCE_W + CHACHA_COUNTER_W + SIDE_W)
) u_chacha_core_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_valid     (job.valid),
    .job_ready     (job.ready),
    .job_encrypt   (job.encrypt),
    .job_nonce     (job.nonce),
    .job_aad       (job.aad),
    .job_aad_bytes (job.aad_bytes),
    .job_text_bytes(job.text_bytes),
    .job_key       (job.key),
    .in_valid      (text_in.valid),
    .in_ready      (text_in.ready),
    .in_block      (text_in.block),
    .in_bytes      (text_in.bytes),
    .in_last       (text_in.last),
    .out_valid     (text_out.valid),
    .out_ready     (text_out.ready),
    .out_block     (text_out.block),
    .out_bytes     (text_out.bytes),
    .out_last      (text_out.last),
    .tag_valid     (tag.valid),
    .tag_ready     (tag.ready),
    .tag_value     (tag.tag),
    .gen_valid     (gen_in_valid),
    .gen_ready     (gen_in_ready),
    .gen_request   ({gen_in_key, gen_in_nonce, gen_in_counter, gen_in_side}),
    .data_last     (data_last),
    .data_bytes    (data_bytes),
    .key_push      (key_push),
    .key_room      (key_room),
    .row_push      (row_push),
    .row_room      (row_room),
    .msg_valid     (msg_valid),
    .msg_ready     (msg_ready),
    .msg_last      (msg_last)
);
