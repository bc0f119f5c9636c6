// AES-GCM lane core

module mcx_gcm_core #(
    parameter int unsigned KEY_SLOTS = 4,
    parameter int unsigned SLOT_W = $clog2(KEY_SLOTS),
    parameter int unsigned ROUND_KEYS = 15,
    parameter int unsigned H_POWERS = 4,
    parameter int unsigned TEXT_BYTES_W = 14,
    parameter int unsigned JOB_DEPTH = 32,
    parameter int unsigned KEYSTREAM_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    // Key slot load
    input  logic                         key_load_valid,
    input  logic [    SLOT_W-1:0]        key_load_slot,
    input  logic                         key_load_aes256,
    input  logic [ROUND_KEYS-1:0][127:0] key_load_round_keys,
    input  logic [  H_POWERS-1:0][127:0] key_load_h_powers,
    output logic [ KEY_SLOTS-1:0]        slot_busy,

    // Jobs
    input  logic                    job_valid,
    output logic                    job_ready,
    input  logic [      SLOT_W-1:0] job_slot,
    input  logic                    job_encrypt,
    input  logic                    job_gmac,
    input  logic [            95:0] job_nonce,
    input  logic [           127:0] job_aad,
    input  logic [             4:0] job_aad_bytes,
    input  logic [TEXT_BYTES_W-1:0] job_text_bytes,

    // Text in
    input  logic         in_valid,
    output logic         in_ready,
    input  logic [127:0] in_block,
    // The job length places the end of the text, and the bound checker holds these to it
    // verilator lint_off UNUSEDSIGNAL
    input  logic [  4:0] in_bytes,
    input  logic         in_last,
    // verilator lint_on UNUSEDSIGNAL

    // Text out
    output logic         out_valid,
    input  logic         out_ready,
    output logic [127:0] out_block,
    output logic [  4:0] out_bytes,
    output logic         out_last,

    // Tags in job order
    output logic         tag_valid,
    input  logic         tag_ready,
    output logic [127:0] tag_value
);

  localparam int unsigned BLOCK_W = 128;
  localparam int unsigned BLOCK_BYTES = 16;
  localparam int unsigned BYTES_W = 5;
  localparam int unsigned BLOCK_SHIFT = $clog2(BLOCK_BYTES);
  localparam int unsigned NONCE_W = 96;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned JOB_W = $clog2(JOB_DEPTH);
  localparam int unsigned BLOCK_COUNT_W = TEXT_BYTES_W - 3;
  localparam int unsigned AUTH_BYTES_W = TEXT_BYTES_W + 1;
  localparam int unsigned SLOT_COUNT_W = $clog2(JOB_DEPTH + 1);
  localparam int unsigned CREDIT_W = $clog2(KEYSTREAM_DEPTH + 1);
  localparam int unsigned AES_WAYS = 2;
  localparam int unsigned KEYSTREAM_WAY = 0;
  localparam int unsigned MASK_WAY = 1;
  localparam int unsigned OUT_W = BLOCK_W + BYTES_W + 1;

  typedef struct packed {
    logic [SLOT_W-1:0]        slot;
    logic                     gmac;
    logic [NONCE_W-1:0]       nonce;
    logic [BLOCK_COUNT_W-1:0] blocks;
  } generate_entry_t;

  typedef struct packed {
    logic [SLOT_W-1:0]        slot;
    logic                     encrypt;
    logic                     gmac;
    logic [BLOCK_COUNT_W-1:0] blocks;
    logic [BYTES_W-1:0]       last_bytes;
    logic [BYTES_W-1:0]       shift;
    logic [BLOCK_COUNT_W-1:0] main_blocks;
    logic [AUTH_BYTES_W-1:0]  auth_bytes;
    logic [TEXT_BYTES_W-1:0]  cipher_bytes;
  } data_entry_t;

  // Job tables, one for each reader, and four pointers with a wrap bit each
  generate_entry_t generate_table[JOB_DEPTH];
  data_entry_t data_table[JOB_DEPTH];
  logic [BLOCK_W-1:0] aad_table[JOB_DEPTH];
  logic [JOB_W:0] write_ptr;
  logic [JOB_W:0] generate_ptr;
  logic [JOB_W:0] data_ptr;
  logic [JOB_W:0] retire_ptr;
  generate_entry_t new_generate;
  data_entry_t new_data;
  logic [BLOCK_W-1:0] new_aad;
  logic job_fire;
  logic jobs_full;

  // Key slots
  logic [KEY_SLOTS-1:0] slot_aes256;
  logic [KEY_SLOTS-1:0][ROUND_KEYS-1:0][BLOCK_W-1:0] slot_round_keys;
  logic [KEY_SLOTS-1:0][H_POWERS-1:0][BLOCK_W-1:0] slot_h_powers;
  logic [KEY_SLOTS-1:0][SLOT_COUNT_W-1:0] slot_jobs;

  // Keystream generator
  generate_entry_t generate_job;
  logic generate_pending;
  logic generate_started;
  logic [BLOCK_COUNT_W-1:0] generate_count;
  logic [BLOCK_COUNT_W-1:0] generate_blocks;
  logic issue_tag_mask;
  logic issue_keystream;
  logic generate_done;
  logic [CREDIT_W-1:0] keystream_credit;
  logic [AES_WAYS-1:0] aes_in_valid;
  logic [NONCE_W-1:0] aes_in_nonce;
  logic [COUNTER_W-1:0] aes_in_counter;
  logic [AES_WAYS-1:0][BLOCK_W-1:0] aes_in_block;
  logic [SLOT_W-1:0] aes_in_slot;
  logic [JOB_W-1:0] aes_in_job;
  logic [AES_WAYS-1:0] aes_out_valid;
  logic [AES_WAYS-1:0][BLOCK_W-1:0] aes_out_block;
  logic [JOB_W-1:0] aes_out_job;
  logic mask_valid;

  // Keystream FIFO, never full at a push because of the credits
  logic keystream_valid;
  logic keystream_pop;
  logic [BLOCK_W-1:0] keystream;
  logic keystream_push;
  // verilator lint_off UNUSEDSIGNAL
  logic keystream_space;
  logic [CREDIT_W-1:0] keystream_count;
  // verilator lint_on UNUSEDSIGNAL

  // Data path
  data_entry_t data_job;
  logic data_pending;
  logic data_empty_job;
  logic [BLOCK_COUNT_W-1:0] data_count;
  logic data_last;
  logic [BYTES_W-1:0] data_bytes;
  logic [BLOCK_W-1:0] data_mask;
  logic [BLOCK_W-1:0] data_masked;
  logic [BLOCK_W-1:0] data_result;
  logic in_fire;
  logic out_space;
  logic [OUT_W-1:0] out_entry;
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(3)-1:0] out_count;
  // verilator lint_on UNUSEDSIGNAL
  logic out_fifo_valid;

  // GHASH input stage
  logic hash_in_valid;
  logic hash_in_empty;
  logic hash_in_first;
  logic hash_in_last;
  logic [BLOCK_W-1:0] hash_in_block;
  logic [BYTES_W-1:0] hash_in_bytes;
  logic [BLOCK_W-1:0] hash_in_aad;
  logic [BYTES_W-1:0] hash_in_shift;
  logic [BLOCK_COUNT_W-1:0] hash_in_main_blocks;
  logic [AUTH_BYTES_W-1:0] hash_in_auth_bytes;
  logic [TEXT_BYTES_W-1:0] hash_in_cipher_bytes;
  logic [SLOT_W-1:0] hash_in_slot;
  logic [JOB_W-1:0] hash_in_index;
  logic hash_valid;
  logic [JOB_W-1:0] hash_job;
  logic [BLOCK_W-1:0] hash_value;

  // Tag table
  logic [BLOCK_W-1:0] tag_table[JOB_DEPTH];
  logic [JOB_DEPTH-1:0] mask_done;
  logic [JOB_DEPTH-1:0] hash_done;
  logic retire_pending;
  logic tag_fire;
  logic [SLOT_W-1:0] retire_slot;

  // Job intake

  assign jobs_full = write_ptr == {~retire_ptr[JOB_W], retire_ptr[JOB_W-1:0]};
  assign job_ready = rst_n && !jobs_full;
  assign job_fire  = job_valid && job_ready;

  // Derive the per-job counts once, at acceptance
  always_comb begin
    logic extra;
    new_data.slot = job_slot;
    new_data.encrypt = job_encrypt;
    new_data.gmac = job_gmac;
    for (int i = 0; i < BLOCK_BYTES; i++) begin
      new_aad[BLOCK_W-1-8*i-:8] = i < int'(job_aad_bytes) ? job_aad[BLOCK_W-1-8*i-:8] : 8'h00;
    end
    new_data.blocks = BLOCK_COUNT_W'(
        (AUTH_BYTES_W'(job_text_bytes) + AUTH_BYTES_W'(BLOCK_BYTES - 1)) >> BLOCK_SHIFT);
    new_data.last_bytes = job_text_bytes[BLOCK_SHIFT-1:0] == '0 ? BYTES_W'(BLOCK_BYTES) :
        BYTES_W'(job_text_bytes[BLOCK_SHIFT-1:0]);
    if (job_gmac) begin
      new_data.shift = job_aad_bytes;
    end else begin
      new_data.shift = job_aad_bytes != '0 ? BYTES_W'(BLOCK_BYTES) : '0;
    end
    extra = (BYTES_W + 1)'(new_data.shift) + (BYTES_W + 1)'(new_data.last_bytes) >
        (BYTES_W + 1)'(BLOCK_BYTES);
    new_data.main_blocks = new_data.blocks == '0 ? '0 :
        new_data.blocks - 1'b1 + BLOCK_COUNT_W'(extra);
    new_data.auth_bytes = job_gmac ? AUTH_BYTES_W'(job_aad_bytes) + AUTH_BYTES_W'(job_text_bytes) :
        AUTH_BYTES_W'(job_aad_bytes);
    new_data.cipher_bytes = job_gmac ? '0 : job_text_bytes;
    new_generate.slot = job_slot;
    new_generate.gmac = job_gmac;
    new_generate.nonce = job_nonce;
    new_generate.blocks = new_data.blocks;
  end

  always_ff @(posedge clk) begin
    if (job_fire) begin
      generate_table[write_ptr[JOB_W-1:0]] <= new_generate;
      data_table[write_ptr[JOB_W-1:0]] <= new_data;
      aad_table[write_ptr[JOB_W-1:0]] <= new_aad;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
    end else if (job_fire) begin
      write_ptr <= write_ptr + 1'b1;
    end
  end

  // Count jobs in flight per slot, so the dispatcher never reloads a slot under a job
  assign retire_slot = data_table[retire_ptr[JOB_W-1:0]].slot;

  for (genvar s = 0; s < KEY_SLOTS; s++) begin : g_slot_jobs
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_jobs[s] <= '0;
      end else begin
        slot_jobs[s] <= slot_jobs[s] + SLOT_COUNT_W'(job_fire && job_slot == SLOT_W'(s)) -
            SLOT_COUNT_W'(tag_fire && retire_slot == SLOT_W'(s));
      end
    end
    assign slot_busy[s] = slot_jobs[s] != '0;
  end

  mcx_key_slots #(
      .KEY_SLOTS (KEY_SLOTS),
      .SLOT_W    (SLOT_W),
      .ROUND_KEYS(ROUND_KEYS),
      .H_POWERS  (H_POWERS)
  ) u_key_slots (
      .clk            (clk),
      .load_valid     (key_load_valid),
      .load_slot      (key_load_slot),
      .load_aes256    (key_load_aes256),
      .load_round_keys(key_load_round_keys),
      .load_h_powers  (key_load_h_powers),
      .slot_aes256    (slot_aes256),
      .slot_round_keys(slot_round_keys),
      .slot_h_powers  (slot_h_powers)
  );

  // Keystream generator

  // E(K, J0) takes the mask way of the pipeline beside the job's first counter block, so a job
  // costs the keystream no cycle. Both ways always carry the same job and share its key slot.
  assign generate_job = generate_table[generate_ptr[JOB_W-1:0]];
  assign generate_pending = generate_ptr != write_ptr;
  assign generate_blocks = generate_job.gmac ? '0 : generate_job.blocks;
  assign issue_tag_mask = generate_pending && !generate_started;
  assign issue_keystream = generate_pending && generate_blocks != '0 && keystream_credit != '0;
  assign generate_done = generate_blocks == '0 ? issue_tag_mask :
      issue_keystream && generate_count + 1'b1 == generate_blocks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      generate_ptr <= '0;
      generate_started <= 1'b0;
      generate_count <= '0;
    end else if (generate_done) begin
      generate_ptr <= generate_ptr + 1'b1;
      generate_started <= 1'b0;
      generate_count <= '0;
    end else begin
      generate_started <= generate_started || issue_tag_mask;
      generate_count   <= generate_count + BLOCK_COUNT_W'(issue_keystream);
    end
  end

  // Reserve keystream FIFO space at issue, so the pipeline never stalls
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      keystream_credit <= CREDIT_W'(KEYSTREAM_DEPTH);
    end else begin
      keystream_credit <= keystream_credit - CREDIT_W'(issue_keystream) + CREDIT_W'(keystream_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aes_in_valid <= '0;
    end else begin
      aes_in_valid[KEYSTREAM_WAY] <= issue_keystream;
      aes_in_valid[MASK_WAY] <= issue_tag_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_tag_mask || issue_keystream) begin
      aes_in_nonce <= generate_job.nonce;
      aes_in_counter <= COUNTER_W'(generate_count) + COUNTER_W'(2);
      aes_in_slot <= generate_job.slot;
      aes_in_job <= generate_ptr[JOB_W-1:0];
    end
  end

  assign aes_in_block[KEYSTREAM_WAY] = {aes_in_nonce, aes_in_counter};
  assign aes_in_block[MASK_WAY] = {aes_in_nonce, COUNTER_W'(1)};

  mcx_aes_pipe #(
      .KEY_SLOTS (KEY_SLOTS),
      .SLOT_W    (SLOT_W),
      .BLOCKS    (AES_WAYS),
      .SIDE_W    (JOB_W),
      .ROUND_KEYS(ROUND_KEYS)
  ) u_aes_pipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (aes_in_valid),
      .in_block       (aes_in_block),
      .in_slot        (aes_in_slot),
      .in_side        (aes_in_job),
      .slot_aes256    (slot_aes256),
      .slot_round_keys(slot_round_keys),
      .out_valid      (aes_out_valid),
      .out_block      (aes_out_block),
      .out_side       (aes_out_job)
  );

  assign keystream_push = aes_out_valid[KEYSTREAM_WAY];
  assign mask_valid = aes_out_valid[MASK_WAY];

  mcx_fifo #(
      .WIDTH(BLOCK_W),
      .DEPTH(KEYSTREAM_DEPTH)
  ) u_keystream_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (keystream_push),
      .in_ready (keystream_space),
      .in_data  (aes_out_block[KEYSTREAM_WAY]),
      .out_valid(keystream_valid),
      .out_ready(keystream_pop),
      .out_data (keystream),
      .count    (keystream_count)
  );

  // Data path

  // The job length decides where each text ends, and a job without text passes in one cycle
  assign data_job = data_table[data_ptr[JOB_W-1:0]];
  assign data_pending = data_ptr != write_ptr;
  assign data_empty_job = data_pending && data_job.blocks == '0;
  assign data_last = data_count + 1'b1 == data_job.blocks;
  assign data_bytes = data_last ? data_job.last_bytes : BYTES_W'(BLOCK_BYTES);
  assign data_mask = {BLOCK_W{1'b1}} << (8 * (BLOCK_BYTES - int'(data_bytes)));
  assign data_masked = in_block & data_mask;
  assign data_result = data_job.gmac ? data_masked : (in_block ^ keystream) & data_mask;

  assign in_ready = rst_n && data_pending && data_job.blocks != '0 && out_space &&
      (data_job.gmac || keystream_valid);
  assign in_fire = in_valid && in_ready;
  assign keystream_pop = in_fire && !data_job.gmac;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_ptr   <= '0;
      data_count <= '0;
    end else if (data_empty_job || (in_fire && data_last)) begin
      data_ptr   <= data_ptr + 1'b1;
      data_count <= '0;
    end else if (in_fire) begin
      data_count <= data_count + 1'b1;
    end
  end

  assign out_entry = {data_result, data_bytes, data_last};

  mcx_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(2)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_fire),
      .in_ready (out_space),
      .in_data  (out_entry),
      .out_valid(out_fifo_valid),
      .out_ready(out_ready),
      .out_data ({out_block, out_bytes, out_last}),
      .count    (out_count)
  );

  assign out_valid = rst_n && out_fifo_valid;

  // Hash the ciphertext, which is the output when encrypting and the input otherwise
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hash_in_valid <= 1'b0;
    end else begin
      hash_in_valid <= in_fire || data_empty_job;
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire || data_empty_job) begin
      hash_in_empty <= data_empty_job;
      hash_in_first <= data_count == '0;
      hash_in_last <= data_last;
      hash_in_block <= (data_job.encrypt && !data_job.gmac) ? data_result : data_masked;
      hash_in_bytes <= data_bytes;
      hash_in_aad <= aad_table[data_ptr[JOB_W-1:0]];
      hash_in_shift <= data_job.shift;
      hash_in_main_blocks <= data_job.main_blocks;
      hash_in_auth_bytes <= data_job.auth_bytes;
      hash_in_cipher_bytes <= data_job.cipher_bytes;
      hash_in_slot <= data_job.slot;
      hash_in_index <= data_ptr[JOB_W-1:0];
    end
  end

  mcx_ghash #(
      .KEY_SLOTS     (KEY_SLOTS),
      .SLOT_W        (SLOT_W),
      .H_POWERS      (H_POWERS),
      .JOB_W         (JOB_W),
      .BLOCK_COUNT_W (BLOCK_COUNT_W),
      .AUTH_BYTES_W  (AUTH_BYTES_W),
      .CIPHER_BYTES_W(TEXT_BYTES_W)
  ) u_ghash (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (hash_in_valid),
      .in_empty        (hash_in_empty),
      .in_first        (hash_in_first),
      .in_last         (hash_in_last),
      .in_block        (hash_in_block),
      .in_bytes        (hash_in_bytes),
      .job_aad         (hash_in_aad),
      .job_shift       (hash_in_shift),
      .job_main_blocks (hash_in_main_blocks),
      .job_auth_bytes  (hash_in_auth_bytes),
      .job_cipher_bytes(hash_in_cipher_bytes),
      .job_slot        (hash_in_slot),
      .job_index       (hash_in_index),
      .slot_h_powers   (slot_h_powers),
      .hash_valid      (hash_valid),
      .hash_job        (hash_job),
      .hash_value      (hash_value)
  );

  // Tag table

  // E(K, J0) and the hash can land in either order, and the second is added to the first
  for (genvar e = 0; e < JOB_DEPTH; e++) begin : g_tag_entry
    logic mask_write;
    logic hash_write;

    assign mask_write = mask_valid && aes_out_job == JOB_W'(e);
    assign hash_write = hash_valid && hash_job == JOB_W'(e);

    always_ff @(posedge clk) begin
      if (mask_write || hash_write) begin
        tag_table[e] <= ((mask_done[e] || hash_done[e]) ? tag_table[e] : '0) ^
            (mask_write ? aes_out_block[MASK_WAY] : '0) ^ (hash_write ? hash_value : '0);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        mask_done[e] <= 1'b0;
        hash_done[e] <= 1'b0;
      end else if (tag_fire && retire_ptr[JOB_W-1:0] == JOB_W'(e)) begin
        mask_done[e] <= 1'b0;
        hash_done[e] <= 1'b0;
      end else begin
        mask_done[e] <= mask_done[e] || mask_write;
        hash_done[e] <= hash_done[e] || hash_write;
      end
    end
  end

  assign retire_pending = retire_ptr != write_ptr;
  assign tag_valid = rst_n && retire_pending && mask_done[retire_ptr[JOB_W-1:0]] &&
      hash_done[retire_ptr[JOB_W-1:0]];
  assign tag_value = tag_table[retire_ptr[JOB_W-1:0]];
  assign tag_fire = tag_valid && tag_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_ptr <= '0;
    end else if (tag_fire) begin
      retire_ptr <= retire_ptr + 1'b1;
    end
  end

endmodule
