// Lane suite cores

module mcx_lane_core
  import mcx_pkg::*;
  import mcx_chacha_pkg::*;
#(
    parameter int unsigned ORDER_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    // AES key slot load
    input  logic                        key_load_valid,
    input  logic   [    KEY_SLOT_W-1:0] key_load_slot,
    input  logic                        key_load_aes256,
    input  block_t [AES_ROUND_KEYS-1:0] key_load_round_keys,
    input  block_t [      H_POWERS-1:0] key_load_h_powers,
    output logic   [     KEY_SLOTS-1:0] slot_busy,

    // Jobs
    input  logic                        job_valid,
    output logic                        job_ready,
    input  logic                        job_chacha,
    input  logic     [  KEY_SLOT_W-1:0] job_slot,
    input  logic                        job_encrypt,
    input  logic                        job_gmac,
    input  logic     [            95:0] job_nonce,
    input  logic     [CHACHA_KEY_W-1:0] job_key,
    input  block_t                      job_aad,
    input  logic     [             4:0] job_aad_bytes,
    input  pkt_len_t                    job_text_bytes,

    // Text in
    input  logic         in_valid,
    output logic         in_ready,
    input  block_t       in_block,
    input  logic   [4:0] in_bytes,
    input  logic         in_last,

    // Text out
    output logic         out_valid,
    input  logic         out_ready,
    output block_t       out_block,
    output logic   [4:0] out_bytes,
    output logic         out_last,

    // Tags in job order
    output logic   tag_valid,
    input  logic   tag_ready,
    output block_t tag_value
);

  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);

  // Suite order at each point, one bit a job, set for ChaCha20-Poly1305
  logic job_fire;
  logic job_has_text;
  logic in_order_space;
  logic in_order_valid;
  logic in_order_chacha;
  logic out_order_space;
  logic out_order_valid;
  logic out_order_chacha;
  logic tag_order_space;
  logic tag_order_valid;
  logic tag_order_chacha;
  logic in_fire;
  logic out_fire;
  logic tag_fire;
  // verilator lint_off UNUSEDSIGNAL
  logic [ORDER_COUNT_W-1:0] in_order_count;
  logic [ORDER_COUNT_W-1:0] out_order_count;
  logic [ORDER_COUNT_W-1:0] tag_order_count;
  // verilator lint_on UNUSEDSIGNAL

  // AES-GCM core ports
  logic gcm_job_valid;
  logic gcm_job_ready;
  logic gcm_in_valid;
  logic gcm_in_ready;
  logic gcm_out_valid;
  logic gcm_out_ready;
  block_t gcm_out_block;
  logic [4:0] gcm_out_bytes;
  logic gcm_out_last;
  logic gcm_tag_valid;
  logic gcm_tag_ready;
  block_t gcm_tag_value;

  // ChaCha20-Poly1305 core ports
  mcx_core_job_if chacha_job ();
  mcx_core_text_if chacha_in ();
  mcx_core_text_if chacha_out ();
  mcx_core_tag_if chacha_tag ();

  // Job steering

  // Take a job only when both cores and every order FIFO have room, so ready follows lane state
  // and never the suite of the job offered. Neither core drops its ready without a job of its
  // own, so a job offered to one core stays offered until that core takes it.
  assign job_ready = rst_n && in_order_space && out_order_space && tag_order_space &&
      gcm_job_ready && chacha_job.ready;
  assign job_fire = job_valid && job_ready;
  assign job_has_text = job_text_bytes != '0;

  assign gcm_job_valid = job_valid && !job_chacha && in_order_space && out_order_space &&
      tag_order_space && chacha_job.ready;

  assign chacha_job.valid = job_valid && job_chacha && in_order_space && out_order_space &&
      tag_order_space && gcm_job_ready;
  assign chacha_job.encrypt = job_encrypt;
  assign chacha_job.nonce = job_nonce;
  assign chacha_job.aad = job_aad;
  assign chacha_job.aad_bytes = job_aad_bytes;
  assign chacha_job.text_bytes = job_text_bytes;
  assign chacha_job.key = job_key;

  // Order FIFOs

  // A job without text has no entry at the text points, so only its tag waits for it
  mcx_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_DEPTH)
  ) u_in_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_fire && job_has_text),
      .in_ready (in_order_space),
      .in_data  (job_chacha),
      .out_valid(in_order_valid),
      .out_ready(in_fire && in_last),
      .out_data (in_order_chacha),
      .count    (in_order_count)
  );

  mcx_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_DEPTH)
  ) u_out_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_fire && job_has_text),
      .in_ready (out_order_space),
      .in_data  (job_chacha),
      .out_valid(out_order_valid),
      .out_ready(out_fire && out_last),
      .out_data (out_order_chacha),
      .count    (out_order_count)
  );

  mcx_fifo #(
      .WIDTH(1),
      .DEPTH(ORDER_DEPTH)
  ) u_tag_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_fire),
      .in_ready (tag_order_space),
      .in_data  (job_chacha),
      .out_valid(tag_order_valid),
      .out_ready(tag_fire),
      .out_data (tag_order_chacha),
      .count    (tag_order_count)
  );

  // Text in

  // Send each block to the core of the oldest job still taking text, whatever the other core
  // is doing
  assign gcm_in_valid = in_valid && in_order_valid && !in_order_chacha;
  assign chacha_in.valid = in_valid && in_order_valid && in_order_chacha;
  assign chacha_in.block = in_block;
  assign chacha_in.bytes = in_bytes;
  assign chacha_in.last = in_last;
  assign in_ready = in_order_valid && (in_order_chacha ? chacha_in.ready : gcm_in_ready);
  assign in_fire = in_valid && in_ready;

  // Text out

  // A core with output of a later job waits, and the core of the oldest job goes on
  assign out_valid = out_order_valid && (out_order_chacha ? chacha_out.valid : gcm_out_valid);
  assign out_block = out_order_chacha ? chacha_out.block : gcm_out_block;
  assign out_bytes = out_order_chacha ? chacha_out.bytes : gcm_out_bytes;
  assign out_last = out_order_chacha ? chacha_out.last : gcm_out_last;
  assign gcm_out_ready = out_ready && out_order_valid && !out_order_chacha;
  assign chacha_out.ready = out_ready && out_order_valid && out_order_chacha;
  assign out_fire = out_valid && out_ready;

  // Tags
  assign tag_valid = tag_order_valid && (tag_order_chacha ? chacha_tag.valid : gcm_tag_valid);
  assign tag_value = tag_order_chacha ? chacha_tag.tag : gcm_tag_value;
  assign gcm_tag_ready = tag_ready && tag_order_valid && !tag_order_chacha;
  assign chacha_tag.ready = tag_ready && tag_order_valid && tag_order_chacha;
  assign tag_fire = tag_valid && tag_ready;

  // Cores

  mcx_gcm_core #(
      .KEY_SLOTS   (KEY_SLOTS),
      .SLOT_W      (KEY_SLOT_W),
      .ROUND_KEYS  (AES_ROUND_KEYS),
      .H_POWERS    (H_POWERS),
      .TEXT_BYTES_W(PKT_LEN_W)
  ) u_gcm_core (
      .clk                (clk),
      .rst_n              (rst_n),
      .key_load_valid     (key_load_valid),
      .key_load_slot      (key_load_slot),
      .key_load_aes256    (key_load_aes256),
      .key_load_round_keys(key_load_round_keys),
      .key_load_h_powers  (key_load_h_powers),
      .slot_busy          (slot_busy),
      .job_valid          (gcm_job_valid),
      .job_ready          (gcm_job_ready),
      .job_slot           (job_slot),
      .job_encrypt        (job_encrypt),
      .job_gmac           (job_gmac),
      .job_nonce          (job_nonce),
      .job_aad            (job_aad),
      .job_aad_bytes      (job_aad_bytes),
      .job_text_bytes     (job_text_bytes),
      .in_valid           (gcm_in_valid),
      .in_ready           (gcm_in_ready),
      .in_block           (in_block),
      .in_bytes           (in_bytes),
      .in_last            (in_last),
      .out_valid          (gcm_out_valid),
      .out_ready          (gcm_out_ready),
      .out_block          (gcm_out_block),
      .out_bytes          (gcm_out_bytes),
      .out_last           (gcm_out_last),
      .tag_valid          (gcm_tag_valid),
      .tag_ready          (gcm_tag_ready),
      .tag_value          (gcm_tag_value)
  );

  mcx_chacha_core u_chacha_core (
      .clk     (clk),
      .rst_n   (rst_n),
      .job     (chacha_job),
      .text_in (chacha_in),
      .text_out(chacha_out),
      .tag     (chacha_tag)
  );

endmodule
