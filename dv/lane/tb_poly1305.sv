// Poly1305 testbench

module tb_poly1305;

  import tb_lane_pkg::*;

  localparam int unsigned BLOCK_COUNT_W = 11;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned LATE_KEY_CYCLES = 30;
  localparam int unsigned HOLD_CYCLES_MAX = 300;

  // Tags that the unit holds for a stopped sink before it stops taking blocks
  localparam int unsigned TAGS_HELD = 8;

  // Extra cycles a phase of the stream scenario may take beyond one cycle a block, per job. A lane
  // spends a packet's text blocks plus four cycles, and the AAD and length blocks take two of
  // them, so Poly1305 may add two.
  localparam int unsigned LONG_JOB_EXTRA = 0;
  localparam int unsigned FRAME_JOB_EXTRA = 2;
  localparam int unsigned SHORT_JOB_EXTRA = 2;

  // Keys are taken for the two jobs that follow the one being hashed
  localparam int unsigned KEYS_AHEAD = 2;

  typedef struct {
    logic [255:0] key;
    int blocks;
    logic [127:0] tag;
    string label;
    int first_block;
    bit late_key;
    int key_accept;
    int first_accept;
    int last_accept;
  } job_t;

  logic clk;

  // Give every clocking block output a declared start value, because Verilator loses drives
  // through the clocking block to a variable that starts from a random value
  logic rst_n = '0;
  logic key_valid = '0;
  logic key_ready;
  logic [255:0] key = '0;
  logic [BLOCK_COUNT_W-1:0] key_blocks = '0;
  logic msg_valid = '0;
  logic msg_ready;
  logic [127:0] msg_block = '0;
  logic msg_last = '0;
  logic tag_valid;
  logic tag_ready = '0;
  logic [127:0] tag;

  // Vectors
  job_t jobs[$];
  logic [127:0] blocks[$];

  // Run state
  string scenario;
  int unsigned cycle;
  int unsigned errors;
  bit abort;
  int tags_checked;
  int lasts_accepted;
  int jobs_offered;
  int blocks_taken;
  int ready_percent;
  int gap_percent;
  int late_percent;
  int hold_percent;
  int most_owed;

  mcx_poly1305 #(
      .BLOCK_COUNT_W(BLOCK_COUNT_W)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .key_valid (key_valid),
      .key_ready (key_ready),
      .key       (key),
      .key_blocks(key_blocks),
      .msg_valid (msg_valid),
      .msg_ready (msg_ready),
      .msg_block (msg_block),
      .msg_last  (msg_last),
      .tag_valid (tag_valid),
      .tag_ready (tag_ready),
      .tag       (tag)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Drive one time unit after the edge and sample just before it, the same on every simulator
  clocking cb @(posedge clk);
    default input #1step output #1;
    input key_ready, msg_ready, tag_valid, tag;
    output rst_n, key_valid, key, key_blocks, msg_valid, msg_block, msg_last, tag_ready;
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
    int code;
    int fd;
    fd = open_vectors("gen_poly_vectors.py", "poly_", scenario, seed, reason);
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
      if (kind == "J") begin
        job_t job;
        logic [255:0] job_key;
        logic [127:0] job_tag;
        code = $fscanf(fd, "%h %d %h %s", job_key, job.blocks, job_tag, job.label);
        if (code != 4) begin
          fail("bad job line");
          finish_test();
        end
        job.key = job_key;
        job.tag = job_tag;
        job.first_block = blocks.size();
        jobs.push_back(job);
      end else if (kind == "B") begin
        logic [127:0] block;
        code = $fscanf(fd, "%h", block);
        blocks.push_back(block);
      end else begin
        fail({"unknown vector line ", kind});
        finish_test();
      end
    end
    $fclose(fd);
    $display("tb: %s: %0d jobs, %0d blocks", scenario, jobs.size(), blocks.size());
  endtask

  // Keys in job order, some held back until the job's first block waits for them
  task automatic drive_keys();
    foreach (jobs[j]) begin
      if (jobs[j].late_key) begin
        while (jobs_offered <= j) begin
          @(cb);
          if (abort) return;
        end
        repeat ($urandom_range(
            LATE_KEY_CYCLES
        )) begin
          @(cb);
          if (abort) return;
        end
      end
      cb.key_valid <= 1'b1;
      cb.key <= jobs[j].key;
      cb.key_blocks <= BLOCK_COUNT_W'(jobs[j].blocks);
      do begin
        @(cb);
        if (abort) begin
          cb.key_valid <= 1'b0;
          return;
        end
      end while (!cb.key_ready);
      jobs[j].key_accept = cycle;
      cb.key_valid <= 1'b0;
      while (chance(
          gap_percent
      )) begin
        @(cb);
        if (abort) return;
      end
    end
  endtask

  // Message blocks with random gaps, noting when each job starts and ends
  task automatic drive_blocks();
    foreach (jobs[j]) begin
      for (int b = 0; b < jobs[j].blocks; b++) begin
        while (chance(
            gap_percent
        )) begin
          cb.msg_valid <= 1'b0;
          @(cb);
          if (abort) return;
        end
        cb.msg_valid <= 1'b1;
        cb.msg_block <= blocks[jobs[j].first_block+b];
        cb.msg_last  <= b == jobs[j].blocks - 1;
        if (b == 0) jobs_offered = j + 1;
        do begin
          @(cb);
          if (abort) begin
            cb.msg_valid <= 1'b0;
            return;
          end
        end while (!cb.msg_ready);
        if (b == 0) jobs[j].first_accept = cycle;
        jobs[j].last_accept = cycle;
        blocks_taken = b == jobs[j].blocks - 1 ? 0 : b + 1;
        if (b == jobs[j].blocks - 1) begin
          lasts_accepted = j + 1;
          if (lasts_accepted - tags_checked > most_owed) most_owed = lasts_accepted - tags_checked;
        end
      end
    end
    cb.msg_valid <= 1'b0;
  endtask

  // Tags in job order, each no earlier than its last block
  task automatic check_tags();
    int hold_cycles = 0;
    while (!abort && tags_checked < jobs.size()) begin
      @(cb);
      if (abort) break;
      if (cb.tag_valid && tag_ready) begin
        if (tags_checked >= lasts_accepted) begin
          fail($sformatf("tag %h before the last block of job %0d", cb.tag, tags_checked));
        end else if (cb.tag !== jobs[tags_checked].tag) begin
          fail($sformatf(
               "job %0d (%s, %0d blocks) tag %h, want %h",
               tags_checked,
               jobs[tags_checked].label,
               jobs[tags_checked].blocks,
               cb.tag,
               jobs[tags_checked].tag
               ));
        end
        tags_checked++;
        if (tags_checked % 50 == 0) begin
          $display("tb: %0d of %0d tags checked at cycle %0d", tags_checked, jobs.size(), cycle);
        end
      end
      // Now and then hold the tags back long enough to fill the tag buffer
      if (hold_cycles > 0) begin
        hold_cycles--;
        cb.tag_ready <= 1'b0;
      end else begin
        if (chance(hold_percent)) hold_cycles = $urandom_range(HOLD_CYCLES_MAX);
        cb.tag_ready <= chance(ready_percent);
      end
    end
  endtask

  task automatic run_traffic();
    abort = 1'b0;
    tags_checked = 0;
    lasts_accepted = 0;
    jobs_offered = 0;
    blocks_taken = 0;
    foreach (jobs[j]) jobs[j].late_key = chance(late_percent);
    cb.rst_n <= 1'b1;
    fork
      drive_keys();
      drive_blocks();
      check_tags();
    join
  endtask

  // Every handshake must be quiet while reset is asserted
  task automatic hold_reset();
    cb.rst_n <= 1'b0;
    cb.key_valid <= 1'b0;
    cb.msg_valid <= 1'b0;
    cb.tag_ready <= 1'b1;
    repeat (RESET_CYCLES) begin
      @(cb);
      if (cb.key_ready || cb.msg_ready || cb.tag_valid) fail("a port offers a transfer in reset");
    end
  endtask

  // Throughput: the blocks of a run of jobs are taken one a cycle, but for the allowed extra
  task automatic check_phase(string prefix, int extra_per_job);
    int first = -1;
    int last = -1;
    int count = 0;
    int total = 0;
    int span;
    foreach (jobs[j]) begin
      if (jobs[j].label.substr(0, prefix.len() - 1) == prefix) begin
        if (first < 0) first = j;
        last = j;
        count++;
        total += jobs[j].blocks;
      end
    end
    if (count == 0) begin
      fail($sformatf("no %s jobs to time", prefix));
      return;
    end
    if (last - first + 1 != count) fail($sformatf("%s jobs are not back to back", prefix));
    span = jobs[last].last_accept - jobs[first].first_accept + 1;
    $display("tb: %s jobs: %0d jobs, %0d blocks in %0d cycles, %0d allowed", prefix, count, total,
             span, total + extra_per_job * count);
    if (span > total + extra_per_job * count) begin
      fail($sformatf("%s jobs: %0d blocks took %0d cycles", prefix, total, span));
    end
  endtask

  // With keys offered early, the key of a job is in before the job two places ahead of it starts
  task automatic check_keys_ahead();
    int late = 0;
    for (int j = KEYS_AHEAD; j < jobs.size(); j++) begin
      if (jobs[j].key_accept > jobs[j-KEYS_AHEAD].first_accept) late++;
    end
    $display("tb: %0d keys taken after the job %0d places ahead started", late, KEYS_AHEAD);
    if (late != 0) fail($sformatf("%0d keys were not taken %0d jobs ahead", late, KEYS_AHEAD));
  endtask

  initial begin
    int seed;
    errors = 0;
    cycle  = 0;
    abort  = 1'b0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "rfc";
    seed = int'($urandom_range(999999));
    $display("tb: scenario %s, vector seed %0d", scenario, seed);
    load_vectors(seed);
    ready_percent = scenario == "stream" ? 100 : 70;
    gap_percent = scenario inside {"stream", "hold"} ? 0 : 20;
    late_percent = scenario inside {"stream", "hold"} ? 0 : 40;
    hold_percent = scenario == "hold" ? 5 : scenario == "stream" ? 0 : 1;
    most_owed = 0;

    hold_reset();

    if (scenario == "reset") begin
      // Reset once a third of the tags are out, then rerun every job from a clean start
      fork
        run_traffic();
        begin
          wait (tags_checked >= jobs.size() / 3);
          repeat ($urandom_range(40)) @(cb);
          // Reset between the first and the last block of a job
          while (blocks_taken == 0) @(cb);
          $display("tb: reset at cycle %0d, %0d tags out, %0d blocks into job %0d", cycle,
                   tags_checked, blocks_taken, lasts_accepted);
          abort = 1'b1;
          cb.rst_n <= 1'b0;
        end
      join
      hold_reset();
    end

    run_traffic();
    if (tags_checked != jobs.size()) begin
      fail($sformatf("%0d of %0d tags seen", tags_checked, jobs.size()));
    end

    // A stopped sink fills the tag buffer, and the unit then holds back the blocks
    if (scenario == "hold") begin
      $display("tb: at most %0d tags owed", most_owed);
      if (most_owed != TAGS_HELD) begin
        fail($sformatf("at most %0d tags owed, want exactly %0d", most_owed, TAGS_HELD));
      end
    end

    if (scenario == "stream") begin
      check_keys_ahead();
      check_phase("long", LONG_JOB_EXTRA);
      check_phase("frame", FRAME_JOB_EXTRA);
      check_phase("short", SHORT_JOB_EXTRA);
    end

    // Nothing may follow the last tag
    cb.tag_ready <= 1'b1;
    repeat (50) begin
      @(cb);
      if (cb.tag_valid) fail("tag after the last job");
    end
    finish_test();
  end

endmodule
