// Lane ChaCha20-Poly1305 core testbench

module tb_chacha_core;

  import tb_lane_pkg::*;

  localparam int unsigned TEXT_BYTES_W = 14;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned JUMBO_BYTES = 1024;

  // A lane spends four cycles on every packet beside its text blocks, so the throughput run of
  // short jobs leaves that gap after each text unless +job_gap says otherwise. Poly1305 needs at
  // least two, for the AAD and lengths blocks.
  localparam int unsigned LANE_GAP = 4;

  typedef struct {
    bit encrypt;
    logic [95:0] nonce;
    int aad_bytes;
    logic [127:0] aad;
    int text_bytes;
    logic [255:0] key;
    logic [127:0] tag;
    int first_block;
    int accept_cycle;
    int first_accept;
    int last_accept;
  } job_t;

  logic clk;

  // Give every clocking block output a declared start value, because Verilator loses drives
  // through the clocking block to a variable that starts from a random value
  logic rst_n = '0;

  logic job_valid = '0;
  logic job_ready;
  logic job_encrypt = '0;
  logic [95:0] job_nonce = '0;
  logic [127:0] job_aad = '0;
  logic [4:0] job_aad_bytes = '0;
  logic [TEXT_BYTES_W-1:0] job_text_bytes = '0;
  logic [255:0] job_key = '0;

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

  mcx_core_job_if job_if ();
  mcx_core_text_if in_if ();
  mcx_core_text_if out_if ();
  mcx_core_tag_if tag_if ();

  // Vectors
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
  int job_gap;
  int first_out_cycle;

  assign job_if.valid = job_valid;
  assign job_if.encrypt = job_encrypt;
  assign job_if.nonce = job_nonce;
  assign job_if.aad = job_aad;
  assign job_if.aad_bytes = job_aad_bytes;
  assign job_if.text_bytes = job_text_bytes;
  assign job_if.key = job_key;
  assign job_ready = job_if.ready;

  assign in_if.valid = in_valid;
  assign in_if.block = in_block;
  assign in_if.bytes = in_bytes;
  assign in_if.last = in_last;
  assign in_ready = in_if.ready;

  assign out_valid = out_if.valid;
  assign out_block = out_if.block;
  assign out_bytes = out_if.bytes;
  assign out_last = out_if.last;
  assign out_if.ready = out_ready;

  assign tag_valid = tag_if.valid;
  assign tag_value = tag_if.tag;
  assign tag_if.ready = tag_ready;

  mcx_chacha_core dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .job     (job_if),
      .text_in (in_if),
      .text_out(out_if),
      .tag     (tag_if)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Drive one time unit after the edge and sample just before it, the same on every simulator
  clocking cb @(posedge clk);
    default input #1step output #1;
    input job_ready, in_ready, out_valid, out_block, out_bytes, out_last, tag_valid, tag_value;
    output job_valid, job_encrypt, job_nonce, job_aad, job_aad_bytes, job_text_bytes, job_key;
    output in_valid, in_block, in_bytes, in_last, out_ready, tag_ready, rst_n;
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

  // Run the generator for the scenario and read its jobs
  task automatic load_vectors(int seed);
    string reason;
    string kind;
    int code;
    int fd;
    fd = open_vectors("gen_chacha_core_vectors.py", "chacha_core_", scenario, seed, reason);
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
        int encrypt;
        int aad_bytes;
        int text_bytes;
        logic [95:0] nonce;
        logic [127:0] aad;
        logic [255:0] key;
        logic [127:0] tag;
        code = $fscanf(fd, "%d %h %d %h %d %h %h", encrypt, nonce, aad_bytes, aad, text_bytes, key,
                       tag);
        if (code != 7) begin
          fail("short job line");
          finish_test();
        end
        job.encrypt = encrypt != 0;
        job.nonce = nonce;
        job.aad_bytes = aad_bytes;
        job.aad = aad;
        job.text_bytes = text_bytes;
        job.key = key;
        job.tag = tag;
        job.first_block = block_in.size();
        jobs.push_back(job);
      end else if (kind == "B") begin
        logic [127:0] data_in;
        logic [127:0] data_out;
        code = $fscanf(fd, "%h %h", data_in, data_out);
        if (code != 2) begin
          fail("short block line");
          finish_test();
        end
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
    $display("tb: %s: %0d jobs, %0d blocks", scenario, jobs.size(), expected_out.size());
  endtask

  // Jobs, with junk past the AAD length
  task automatic drive_jobs();
    for (int j = 0; j < jobs.size(); j++) begin
      cb.job_valid <= 1'b1;
      cb.job_encrypt <= jobs[j].encrypt;
      cb.job_nonce <= jobs[j].nonce;
      cb.job_aad <= jobs[j].aad | (random_block() & tail_mask(jobs[j].aad_bytes));
      cb.job_aad_bytes <= 5'(jobs[j].aad_bytes);
      cb.job_text_bytes <= TEXT_BYTES_W'(jobs[j].text_bytes);
      cb.job_key <= jobs[j].key;
      do begin
        @(cb);
        if (abort) begin
          cb.job_valid <= 1'b0;
          return;
        end
      end while (!cb.job_ready);
      jobs[j].accept_cycle = cycle;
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

  // Text, with junk past the byte count of each last block. The first block goes out at once,
  // so the first job measures the latency of the core alone.
  task automatic drive_data();
    foreach (jobs[j]) begin
      int blocks = block_count(jobs[j].text_bytes);
      for (int b = 0; b < blocks; b++) begin
        bit last = b == blocks - 1;
        int bytes = last ? jobs[j].text_bytes - BLOCK_BYTES * b : BLOCK_BYTES;
        while (j + b != 0 && chance(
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
      if (blocks != 0) begin
        repeat (job_gap) begin
          cb.in_valid <= 1'b0;
          @(cb);
          if (abort) return;
        end
      end
    end
    cb.in_valid <= 1'b0;
  endtask

  // Outputs and output backpressure
  task automatic monitor_outputs();
    while (!abort && (out_checked < expected_out.size() || tags_checked < jobs.size())) begin
      @(cb);
      if (abort) break;
      if (cb.out_valid && first_out_cycle < 0) first_out_cycle = cycle;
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
                 "job %0d (%0d bytes, aad %0d, encrypt %0b) tag %h, want %h",
                 tags_checked,
                 job.text_bytes,
                 job.aad_bytes,
                 job.encrypt,
                 cb.tag_value,
                 job.tag
                 ));
          end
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
    first_out_cycle = -1;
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
    cb.out_ready <= 1'b1;
    cb.tag_ready <= 1'b1;
    repeat (RESET_CYCLES) begin
      @(cb);
      if (cb.job_ready || cb.in_ready || cb.out_valid || cb.tag_valid) begin
        fail("a port offers a transfer in reset");
      end
    end
  endtask

  // Every text block must be taken in the cycle it is offered, so the core sustains 16 bytes a
  // cycle of text, with the gap left between texts
  task automatic check_span(string name, int first, int last);
    int blocks = 0;
    int texts = 0;
    int span;
    int offered;
    for (int j = first; j < last; j++) begin
      blocks += block_count(jobs[j].text_bytes);
      if (jobs[j].text_bytes != 0) texts++;
    end
    span = jobs[last-1].last_accept - jobs[first].first_accept + 1;
    offered = blocks + job_gap * (texts - 1);
    $display("tb: %s: %0d jobs, %0d blocks in %0d cycles, %0d offered, %0.2f bytes a text cycle",
             name, last - first, blocks, span, offered,
             real'(BLOCK_BYTES * blocks) / real'(span - job_gap * (texts - 1)));
    if (span != offered) begin
      fail($sformatf("%s: %0d blocks offered over %0d cycles took %0d", name, blocks, offered, span
           ));
    end
  endtask

  task automatic check_throughput();
    if (gap_percent != 0 || ready_percent != 100) return;
    if (scenario == "burst") begin
      check_span("short jobs", 0, 300);
      check_span("short and empty jobs", 0, jobs.size());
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
    if (!$value$plusargs("job_gap=%d", job_gap)) job_gap = scenario == "burst" ? LANE_GAP : 0;

    repeat (RESET_CYCLES) @(cb);

    if (scenario == "reset") begin
      // Reset once a third of the tags are out, then rerun every job from a clean start with the
      // first job offered in the first cycle out of reset
      fork
        run_traffic();
        begin
          wait (tags_checked >= jobs.size() / 3);
          repeat ($urandom_range(20)) @(cb);
          $display("tb: reset at cycle %0d with %0d tags and %0d blocks out", cycle, tags_checked,
                   out_checked);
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
    if (jobs[0].text_bytes != 0) begin
      $display("tb: first text block out %0d cycles after its job was taken",
               first_out_cycle - jobs[0].accept_cycle);
    end
    check_throughput();

    // Nothing may follow the last tag
    repeat (50) begin
      @(cb);
      if (cb.out_valid || cb.tag_valid) fail("output after the last job");
    end
    finish_test();
  end

endmodule
