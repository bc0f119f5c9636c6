// Lane GCM core testbench

module tb_gcm_core;

  import tb_lane_pkg::*;

  localparam int unsigned KEY_SLOTS = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned ROUND_KEYS = 15;
  localparam int unsigned H_POWERS = 4;
  localparam int unsigned TEXT_BYTES_W = 14;
  localparam int unsigned WATCHDOG_CYCLES = 300000;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned JUMBO_BYTES = 1024;

  typedef struct {
    int key;
    bit encrypt;
    bit gmac;
    logic [95:0] nonce;
    int aad_bytes;
    logic [127:0] aad;
    int text_bytes;
    logic [127:0] tag;
    int first_block;
    int slot;
    int first_accept;
    int last_accept;
  } job_t;

  logic clk;

  // Give every clocking block output a declared start value, because Verilator loses drives
  // through the clocking block to a variable that starts from a random value
  logic rst_n = '0;

  logic key_load_valid = '0;
  logic [SLOT_W-1:0] key_load_slot = '0;
  logic key_load_aes256 = '0;
  logic [ROUND_KEYS-1:0][127:0] key_load_round_keys = '0;
  logic [H_POWERS-1:0][127:0] key_load_h_powers = '0;
  logic [KEY_SLOTS-1:0] slot_busy;

  logic job_valid = '0;
  logic job_ready;
  logic [SLOT_W-1:0] job_slot = '0;
  logic job_encrypt = '0;
  logic job_gmac = '0;
  logic [95:0] job_nonce = '0;
  logic [127:0] job_aad = '0;
  logic [4:0] job_aad_bytes = '0;
  logic [TEXT_BYTES_W-1:0] job_text_bytes = '0;

  logic in_valid = '0;
  logic in_ready;
  logic [127:0] in_block = '0;
  logic [4:0] in_bytes = '0;
  logic in_last = '0;

  logic out_valid;
  logic out_ready = '0;
  logic [127:0] out_block;
  logic [4:0] out_bytes;
  logic out_last;

  logic tag_valid;
  logic tag_ready = '0;
  logic [127:0] tag_value;

  // Vectors
  bit key_aes256[$];
  logic [ROUND_KEYS-1:0][127:0] key_round_keys[$];
  logic [H_POWERS-1:0][127:0] key_h_powers[$];
  job_t jobs[$];
  logic [127:0] block_in[$];
  logic [127:0] block_out[$];
  text_t expected_out[$];

  // Run state
  string scenario;
  int unsigned cycle;
  int unsigned errors;
  bit abort;
  int out_checked;
  int tags_checked;
  int jobs_issued;
  int ready_percent;
  int gap_percent;
  int slot_key[KEY_SLOTS];
  int slot_used[KEY_SLOTS];
  int slot_jobs[KEY_SLOTS];

  mcx_gcm_core dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .key_load_valid     (key_load_valid),
      .key_load_slot      (key_load_slot),
      .key_load_aes256    (key_load_aes256),
      .key_load_round_keys(key_load_round_keys),
      .key_load_h_powers  (key_load_h_powers),
      .slot_busy          (slot_busy),
      .job_valid          (job_valid),
      .job_ready          (job_ready),
      .job_slot           (job_slot),
      .job_encrypt        (job_encrypt),
      .job_gmac           (job_gmac),
      .job_nonce          (job_nonce),
      .job_aad            (job_aad),
      .job_aad_bytes      (job_aad_bytes),
      .job_text_bytes     (job_text_bytes),
      .in_valid           (in_valid),
      .in_ready           (in_ready),
      .in_block           (in_block),
      .in_bytes           (in_bytes),
      .in_last            (in_last),
      .out_valid          (out_valid),
      .out_ready          (out_ready),
      .out_block          (out_block),
      .out_bytes          (out_bytes),
      .out_last           (out_last),
      .tag_valid          (tag_valid),
      .tag_ready          (tag_ready),
      .tag_value          (tag_value)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Drive one time unit after the edge and sample just before it, the same on every simulator
  clocking cb @(posedge clk);
    default input #1step output #1;
    input job_ready, in_ready, out_valid, out_block, out_bytes, out_last, tag_valid, tag_value;
    input slot_busy;
    output key_load_valid, key_load_slot, key_load_aes256, key_load_round_keys, key_load_h_powers;
    output job_valid, job_slot, job_encrypt, job_gmac, job_nonce, job_aad, job_aad_bytes;
    output job_text_bytes, in_valid, in_block, in_bytes, in_last, out_ready, tag_ready, rst_n;
  endclocking

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic finish_test();
    tb_lane_pkg::finish_test(errors, $sformatf("%s, %0d jobs", scenario, jobs.size()));
  endtask

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      fail($sformatf("watchdog: %0d of %0d tags out", tags_checked, jobs.size()));
      finish_test();
    end
  end

  // Generate and read the vectors
  task automatic load_vectors(int seed);
    string reason;
    string kind;
    int fd;
    int code;
    int index;
    int flag;
    fd = open_vectors("gen_vectors.py", "", scenario, seed, reason);
    if (fd == 0) begin
      fail(reason);
      finish_test();
    end
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) begin
        fail("vector file ends without its end line");
        finish_test();
      end
      if (kind == "E") break;
      if (kind == "K") begin
        logic [ROUND_KEYS-1:0][127:0] round_keys;
        logic [  H_POWERS-1:0][127:0] h_powers;
        code = $fscanf(fd, "%d %d", index, flag);
        for (int r = 0; r < ROUND_KEYS; r++) round_keys[r] = tb_lane_pkg::read_word(fd);
        for (int p = 0; p < H_POWERS; p++) h_powers[p] = tb_lane_pkg::read_word(fd);
        key_aes256.push_back(flag != 0);
        key_round_keys.push_back(round_keys);
        key_h_powers.push_back(h_powers);
      end else if (kind == "J") begin
        job_t job;
        int   encrypt;
        int   gmac;
        code = $fscanf(
            fd,
            "%d %d %d %h %d %h %d %h",
            job.key,
            encrypt,
            gmac,
            job.nonce,
            job.aad_bytes,
            job.aad,
            job.text_bytes,
            job.tag
        );
        job.encrypt = encrypt != 0;
        job.gmac = gmac != 0;
        job.first_block = block_in.size();
        jobs.push_back(job);
      end else if (kind == "B") begin
        logic [127:0] data_in;
        logic [127:0] data_out;
        code = $fscanf(fd, "%h %h", data_in, data_out);
        block_in.push_back(data_in);
        block_out.push_back(data_out);
      end else begin
        fail({"unknown vector line ", kind});
        finish_test();
      end
    end
    $fclose(fd);

    // Expected text out, in job order
    foreach (jobs[j])
      expect_text(expected_out, block_out, j, jobs[j].first_block, jobs[j].text_bytes);
    $display("tb: %s: %0d keys, %0d jobs, %0d blocks", scenario, key_aes256.size(), jobs.size(),
             expected_out.size());
  endtask

  // Jobs, loading a key into the least recently used slot that has no job left
  task automatic drive_jobs();
    for (int j = 0; j < jobs.size(); j++) begin
      int slot = -1;
      for (int s = 0; s < KEY_SLOTS; s++) if (slot_key[s] == jobs[j].key) slot = s;
      if (slot < 0) begin
        slot = 0;
        for (int s = 1; s < KEY_SLOTS; s++) if (slot_used[s] < slot_used[slot]) slot = s;
        while (slot_jobs[slot] != 0 || cb.slot_busy[slot]) begin
          @(cb);
          if (abort) return;
        end
        cb.key_load_valid <= 1'b1;
        cb.key_load_slot <= SLOT_W'(slot);
        cb.key_load_aes256 <= key_aes256[jobs[j].key];
        cb.key_load_round_keys <= key_round_keys[jobs[j].key];
        cb.key_load_h_powers <= key_h_powers[jobs[j].key];
        slot_key[slot] = jobs[j].key;
        if (chance(gap_percent)) begin
          @(cb);
          cb.key_load_valid <= 1'b0;
          if (abort) return;
        end
      end
      slot_used[slot] = j;
      jobs[j].slot = slot;
      cb.job_valid <= 1'b1;
      cb.job_slot <= SLOT_W'(slot);
      cb.job_encrypt <= jobs[j].encrypt;
      cb.job_gmac <= jobs[j].gmac;
      cb.job_nonce <= jobs[j].nonce;
      cb.job_aad <= jobs[j].aad | (random_block() & tail_mask(jobs[j].aad_bytes));
      cb.job_aad_bytes <= 5'(jobs[j].aad_bytes);
      cb.job_text_bytes <= TEXT_BYTES_W'(jobs[j].text_bytes);
      do begin
        @(cb);
        cb.key_load_valid <= 1'b0;
        if (abort) begin
          cb.job_valid <= 1'b0;
          return;
        end
      end while (!cb.job_ready);
      jobs_issued = j + 1;
      cb.job_valid <= 1'b0;
      while (chance(
          gap_percent
      )) begin
        @(cb);
        if (abort) return;
      end
    end
  endtask

  // Text, with junk past the byte count of each last block
  task automatic drive_data();
    foreach (jobs[j]) begin
      int blocks = block_count(jobs[j].text_bytes);
      for (int b = 0; b < blocks; b++) begin
        bit last = b == blocks - 1;
        int bytes = last ? jobs[j].text_bytes - BLOCK_BYTES * b : BLOCK_BYTES;
        while (chance(
            gap_percent
        )) begin
          cb.in_valid <= 1'b0;
          @(cb);
          if (abort) return;
        end
        cb.in_valid <= 1'b1;
        cb.in_block <= block_in[jobs[j].first_block+b] | (random_block() & tail_mask(bytes));
        cb.in_bytes <= 5'(bytes);
        cb.in_last  <= last;
        do begin
          @(cb);
          if (abort) begin
            cb.in_valid <= 1'b0;
            return;
          end
        end while (!cb.in_ready);
        if (b == 0) jobs[j].first_accept = cycle;
        jobs[j].last_accept = cycle;
      end
    end
    cb.in_valid <= 1'b0;
  endtask

  // Outputs, slot accounting and output backpressure
  task automatic monitor_outputs();
    while (!abort && (out_checked < expected_out.size() || tags_checked < jobs.size())) begin
      @(cb);
      if (abort) break;
      for (int s = 0; s < KEY_SLOTS; s++) begin
        if (cb.slot_busy[s] != (slot_jobs[s] != 0)) begin
          fail($sformatf(
               "slot %0d busy %0b with %0d jobs in flight", s, cb.slot_busy[s], slot_jobs[s]));
        end
      end
      if (job_valid && cb.job_ready) slot_jobs[job_slot]++;
      if (cb.out_valid && out_ready) begin
        string error;
        if (out_checked >= expected_out.size()) begin
          fail("text block beyond the last job");
        end else begin
          error = text_error(out_checked, "", expected_out[out_checked], cb.out_block, cb.out_bytes,
                             cb.out_last);
          if (error != "") fail(error);
        end
        out_checked++;
      end
      if (cb.tag_valid && tag_ready) begin
        if (tags_checked >= jobs_issued) begin
          fail("tag for a job never accepted");
        end else begin
          job_t job = jobs[tags_checked];
          if (cb.tag_value !== job.tag) begin
            fail($sformatf(
                 "job %0d (%0d bytes, aad %0d, gmac %0b, encrypt %0b) tag %h, want %h",
                 tags_checked,
                 job.text_bytes,
                 job.aad_bytes,
                 job.gmac,
                 job.encrypt,
                 cb.tag_value,
                 job.tag
                 ));
          end
          slot_jobs[job.slot]--;
        end
        tags_checked++;
        if (tags_checked % 100 == 0) begin
          $display("tb: %0d of %0d tags checked at cycle %0d", tags_checked, jobs.size(), cycle);
        end
      end
      cb.out_ready <= chance(ready_percent);
      cb.tag_ready <= chance(ready_percent);
    end
  endtask

  task automatic run_traffic();
    abort = 1'b0;
    out_checked = 0;
    tags_checked = 0;
    jobs_issued = 0;
    for (int s = 0; s < KEY_SLOTS; s++) begin
      slot_key[s]  = -1;
      slot_used[s] = -1 - s;
      slot_jobs[s] = 0;
    end
    cb.rst_n <= 1'b1;
    fork
      drive_jobs();
      drive_data();
      monitor_outputs();
    join
  endtask

  // Every port must be quiet while reset is asserted
  task automatic hold_reset();
    cb.rst_n <= 1'b0;
    cb.job_valid <= 1'b0;
    cb.in_valid <= 1'b0;
    cb.key_load_valid <= 1'b0;
    cb.out_ready <= 1'b1;
    cb.tag_ready <= 1'b1;
    repeat (RESET_CYCLES) begin
      @(cb);
      if (cb.job_ready || cb.in_ready || cb.out_valid || cb.tag_valid) begin
        fail("a port offers a transfer in reset");
      end
    end
  endtask

  // Throughput: every text block is taken in the cycle after the one before, across job and key
  // changes
  task automatic check_span(string name, int first, int last);
    int blocks = 0;
    int span;
    for (int j = first; j < last; j++) blocks += block_count(jobs[j].text_bytes);
    span = jobs[last-1].last_accept - jobs[first].first_accept + 1;
    $display("tb: %s: %0d jobs, %0d blocks in %0d cycles", name, last - first, blocks, span);
    if (span != blocks) begin
      fail($sformatf("%s: %0d blocks took %0d cycles", name, blocks, span));
    end
  endtask

  task automatic check_throughput();
    if (gap_percent != 0 || ready_percent != 100) return;
    if (scenario == "burst") begin
      check_span("GCM 1 to 64 bytes", 0, 200);
      check_span("GMAC 1 to 64 bytes", 200, 400);
      check_span("GCM 16 to 64 bytes", 400, 500);
      check_span("whole burst", 0, 500);
    end
    foreach (jobs[j]) begin
      if (jobs[j].text_bytes >= JUMBO_BYTES) begin
        check_span($sformatf("job %0d of %0d bytes", j, jobs[j].text_bytes), j, j + 1);
      end
    end
  endtask

  initial begin
    int seed;
    errors = 0;
    cycle = 0;
    abort = 1'b0;
    key_load_valid = 1'b0;
    job_valid = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    tag_ready = 1'b0;
    rst_n = 1'b0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "lengths";
    seed = int'($urandom_range(999999));
    $display("tb: scenario %s, vector seed %0d", scenario, seed);
    load_vectors(seed);
    ready_percent = (scenario == "burst" || scenario == "jumbo") ? 100 : 70;
    gap_percent   = (scenario == "burst" || scenario == "jumbo") ? 0 : 20;

    repeat (RESET_CYCLES) @(cb);

    if (scenario == "reset") begin
      // Reset once a third of the tags are out, then rerun every job from a clean start with the
      // first key load and job offered in the first cycle out of reset
      fork
        run_traffic();
        begin
          wait (tags_checked >= jobs.size() / 3);
          repeat ($urandom_range(20)) @(cb);
          $display("tb: reset at cycle %0d with %0d tags out", cycle, tags_checked);
          abort = 1'b1;
          cb.rst_n <= 1'b0;
        end
      join
      hold_reset();
      gap_percent = 0;
    end

    run_traffic();
    if (out_checked != expected_out.size() || tags_checked != jobs.size()) begin
      fail($sformatf(
           "%0d of %0d blocks and %0d of %0d tags seen",
           out_checked,
           expected_out.size(),
           tags_checked,
           jobs.size()
           ));
    end
    check_throughput();

    // Nothing may follow the last tag
    repeat (50) begin
      @(cb);
      if (cb.out_valid || cb.tag_valid) fail("output after the last job");
      if (cb.slot_busy != '0) fail("slot still busy after the last tag");
    end
    finish_test();
  end

endmodule
