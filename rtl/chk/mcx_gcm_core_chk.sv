// Checkers on the lane GCM core

module mcx_gcm_core_chk #(
    parameter int unsigned KEY_SLOTS = 4,
    parameter int unsigned SLOT_W = 2,
    parameter int unsigned TEXT_BYTES_W = 14,
    parameter int unsigned JOB_DEPTH = 32,
    parameter int unsigned KEYSTREAM_DEPTH = 32,
    parameter int unsigned JOB_W = 5,
    parameter int unsigned CREDIT_W = 6
) (
    input logic clk,
    input logic rst_n,

    input logic                 key_load_valid,
    input logic [   SLOT_W-1:0] key_load_slot,
    input logic [KEY_SLOTS-1:0] slot_busy,

    input logic                    job_valid,
    input logic                    job_ready,
    input logic [      SLOT_W-1:0] job_slot,
    input logic                    job_encrypt,
    input logic                    job_gmac,
    input logic [            95:0] job_nonce,
    input logic [           127:0] job_aad,
    input logic [             4:0] job_aad_bytes,
    input logic [TEXT_BYTES_W-1:0] job_text_bytes,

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

    input logic                 data_last,
    input logic [          4:0] data_bytes,
    input logic                 issue_tag_mask,
    input logic                 issue_keystream,
    input logic                 generate_started,
    input logic                 generate_done,
    input logic                 keystream_push,
    input logic                 keystream_space,
    input logic [ CREDIT_W-1:0] keystream_credit,
    input logic                 mask_valid,
    input logic [    JOB_W-1:0] aes_out_job,
    input logic                 hash_valid,
    input logic [    JOB_W-1:0] hash_job,
    input logic [JOB_DEPTH-1:0] mask_done,
    input logic [JOB_DEPTH-1:0] hash_done
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam int unsigned BLOCK_BYTES = 16;

  function automatic logic [127:0] tail_mask(input logic [4:0] bytes);
    return ~({128{1'b1}} << (8 * (BLOCK_BYTES - int'(bytes))));
  endfunction

  // Handshakes
  mcx_valid_ready_chk #(
      .WIDTH(SLOT_W + 2 + 96 + 128 + 5 + TEXT_BYTES_W)
  ) u_job_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(job_valid),
      .ready(job_ready),
      .payload({job_slot, job_encrypt, job_gmac, job_nonce, job_aad, job_aad_bytes, job_text_bytes})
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

  // Ports in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !job_ready && !in_ready && !out_valid && !tag_valid)
  else $error("a port offers a transfer in reset");

  // Requests
  a_load_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) key_load_valid |-> !slot_busy[key_load_slot])
  else $error("key slot %0d loaded while a job uses it", key_load_slot);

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
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_valid |-> (out_block & tail_mask(
      out_bytes
  )) == '0)
  else $error("output bytes past the count are not zero");

  // Keystream credits
  a_keystream_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) keystream_push |-> keystream_space)
  else $error("keystream pushed into a full FIFO");

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(keystream_credit) <= KEYSTREAM_DEPTH)
  else $error("keystream credit %0d above depth", keystream_credit);

  // E(K, J0) no later than the first counter block
  a_mask_leads :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      issue_keystream || generate_done |-> generate_started || issue_tag_mask)
  else $error("keystream issued before the tag mask of its job");

  // Tag table entries are written once each
  a_mask_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mask_valid |-> !mask_done[aes_out_job])
  else $error("tag mask of job %0d written twice", aes_out_job);

  a_hash_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) hash_valid |-> !hash_done[hash_job])
  else $error("hash of job %0d written twice", hash_job);

endmodule

bind mcx_gcm_core mcx_gcm_core_chk #(
    .KEY_SLOTS      (KEY_SLOTS),
    .SLOT_W         (SLOT_W),
    .TEXT_BYTES_W   (TEXT_BYTES_W),
    .JOB_DEPTH      (JOB_DEPTH),
    .KEYSTREAM_DEPTH(KEYSTREAM_DEPTH),
    .JOB_W          (JOB_W),
    .CREDIT_W       (CREDIT_W)
) u_gcm_core_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .key_load_valid  (key_load_valid),
    .key_load_slot   (key_load_slot),
    .slot_busy       (slot_busy),
    .job_valid       (job_valid),
    .job_ready       (job_ready),
    .job_slot        (job_slot),
    .job_encrypt     (job_encrypt),
    .job_gmac        (job_gmac),
    .job_nonce       (job_nonce),
    .job_aad         (job_aad),
    .job_aad_bytes   (job_aad_bytes),
    .job_text_bytes  (job_text_bytes),
    .in_valid        (in_valid),
    .in_ready        (in_ready),
    .in_block        (in_block),
    .in_bytes        (in_bytes),
    .in_last         (in_last),
    .out_valid       (out_valid),
    .out_ready       (out_ready),
    .out_block       (out_block),
    .out_bytes       (out_bytes),
    .out_last        (out_last),
    .tag_valid       (tag_valid),
    .tag_ready       (tag_ready),
    .tag_value       (tag_value),
    .data_last       (data_last),
    .data_bytes      (data_bytes),
    .issue_tag_mask  (issue_tag_mask),
    .issue_keystream (issue_keystream),
    .generate_started(generate_started),
    .generate_done   (generate_done),
    .keystream_push  (keystream_push),
    .keystream_space (keystream_space),
    .keystream_credit(keystream_credit),
    .mask_valid      (mask_valid),
    .aes_out_job     (aes_out_job),
    .hash_valid      (hash_valid),
    .hash_job        (hash_job),
    .mask_done       (mask_done),
    .hash_done       (hash_done)
);
