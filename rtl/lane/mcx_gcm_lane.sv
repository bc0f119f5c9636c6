// Crypto lane

module mcx_gcm_lane
  import mcx_pkg::*;
  import mcx_chacha_pkg::*;
(
    input logic clk,
    input logic rst_n,

    mcx_lane_job_if.sink    lane_job,
    mcx_link_if.walker      link,
    mcx_cell_rd_if.reader   rd,
    mcx_cell_wr_if.source   wr,
    mcx_lane_done_if.source lane_done
);

  localparam int unsigned COUNT_W = 5;

  lane_job_t held_job;
  key_material_t held_keys;
  logic held_valid;
  logic held_issue;
  logic [KEY_SLOTS-1:0] slot_busy;
  logic key_conflict;
  logic aes_key_load;
  logic frame_job_valid;
  logic frame_job_ready;

  logic core_job_valid;
  logic core_job_ready;
  logic [KEY_SLOT_W-1:0] core_job_slot;
  logic core_job_encrypt;
  logic core_job_gmac;
  logic core_job_chacha;
  logic [CHACHA_KEY_W-1:0] core_job_key;
  logic [95:0] core_job_nonce;
  logic [AES_BLOCK_W-1:0] core_job_aad;
  logic [COUNT_W-1:0] core_job_aad_bytes;
  pkt_len_t core_job_text_bytes;
  logic core_in_valid;
  logic core_in_ready;
  logic [AES_BLOCK_W-1:0] core_in_block;
  logic [COUNT_W-1:0] core_in_bytes;
  logic core_in_last;
  logic core_out_valid;
  logic core_out_ready;
  logic [AES_BLOCK_W-1:0] core_out_block;
  logic [COUNT_W-1:0] core_out_bytes;
  logic core_out_last;
  logic core_tag_valid;
  logic core_tag_ready;
  logic [AES_BLOCK_W-1:0] core_tag;

  logic lane_rst_n;

  // Reset stage

  // Take the reset through a lane register, so the reset tree of the lane starts at a register
  // and not at the engine's reset port. The lane enters reset one cycle after the engine's port
  // and leaves it on the same edge as the other units, which the top releases one cycle late.
  always_ff @(posedge clk) begin
    lane_rst_n <= rst_n;
  end

  // Job input register

  // Register every job with its keys here, so the key slot selects the busy bit and the slot to
  // load from a lane flop and ready depends on lane state alone. No path from dispatch then runs
  // on into the framer or the core.
  assign lane_job.ready = lane_rst_n && (!held_valid || held_issue);

  always_ff @(posedge clk) begin
    if (!lane_rst_n) begin
      held_valid <= 1'b0;
    end else if (lane_job.ready) begin
      held_valid <= lane_job.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lane_job.ready) begin
      held_job  <= lane_job.job;
      held_keys <= lane_job.keys;
    end
  end

  // Hold an AES job that would reload a key slot still in use. A ChaCha20 job leaves the AES
  // slots alone and takes its key from round keys 0 and 1 of the context.
  assign aes_key_load = held_job.key_load && !held_job.chacha;
  assign key_conflict = aes_key_load && slot_busy[held_job.key_slot];
  assign core_job_key = {held_keys.round_keys[0], held_keys.round_keys[1]};
  assign frame_job_valid = held_valid && !key_conflict;
  assign held_issue = frame_job_valid && frame_job_ready;

  mcx_esp_frame u_frame (
      .clk                (clk),
      .rst_n              (lane_rst_n),
      .job_valid          (frame_job_valid),
      .job_ready          (frame_job_ready),
      .job                (held_job),
      .queued_blocks      (lane_job.queued_blocks),
      .core_job_valid     (core_job_valid),
      .core_job_ready     (core_job_ready),
      .core_job_slot      (core_job_slot),
      .core_job_encrypt   (core_job_encrypt),
      .core_job_gmac      (core_job_gmac),
      .core_job_chacha    (core_job_chacha),
      .core_job_nonce     (core_job_nonce),
      .core_job_aad       (core_job_aad),
      .core_job_aad_bytes (core_job_aad_bytes),
      .core_job_text_bytes(core_job_text_bytes),
      .core_in_valid      (core_in_valid),
      .core_in_ready      (core_in_ready),
      .core_in_block      (core_in_block),
      .core_in_bytes      (core_in_bytes),
      .core_in_last       (core_in_last),
      .core_out_valid     (core_out_valid),
      .core_out_ready     (core_out_ready),
      .core_out_block     (core_out_block),
      .core_out_bytes     (core_out_bytes),
      .core_out_last      (core_out_last),
      .core_tag_valid     (core_tag_valid),
      .core_tag_ready     (core_tag_ready),
      .core_tag           (core_tag),
      .link               (link),
      .rd                 (rd),
      .wr                 (wr),
      .lane_done          (lane_done)
  );

  // The AES key slot loads in the cycle the job enters the core, ahead of its first keystream
  // block
  mcx_lane_core u_core (
      .clk                (clk),
      .rst_n              (lane_rst_n),
      .key_load_valid     (held_issue && aes_key_load),
      .key_load_slot      (held_job.key_slot),
      .key_load_aes256    (held_keys.aes256),
      .key_load_round_keys(held_keys.round_keys),
      .key_load_h_powers  (held_keys.h_powers),
      .slot_busy          (slot_busy),
      .job_valid          (core_job_valid),
      .job_ready          (core_job_ready),
      .job_chacha         (core_job_chacha),
      .job_slot           (core_job_slot),
      .job_encrypt        (core_job_encrypt),
      .job_gmac           (core_job_gmac),
      .job_nonce          (core_job_nonce),
      .job_key            (core_job_key),
      .job_aad            (core_job_aad),
      .job_aad_bytes      (core_job_aad_bytes),
      .job_text_bytes     (core_job_text_bytes),
      .in_valid           (core_in_valid),
      .in_ready           (core_in_ready),
      .in_block           (core_in_block),
      .in_bytes           (core_in_bytes),
      .in_last            (core_in_last),
      .out_valid          (core_out_valid),
      .out_ready          (core_out_ready),
      .out_block          (core_out_block),
      .out_bytes          (core_out_bytes),
      .out_last           (core_out_last),
      .tag_valid          (core_tag_valid),
      .tag_ready          (core_tag_ready),
      .tag_value          (core_tag)
  );

endmodule
