// ESP lane testbench

module tb_esp_lane;
  import mcx_pkg::*;

  localparam int unsigned MAX_CYCLES = 400000;
  localparam int unsigned WORD_BYTES = 16;
  localparam int unsigned GROWTH_BYTES = 100;

  typedef struct {
    crypto_ctx_t   ctx;
    pkt_desc_t     desc;
    seq_t          seq;
    key_material_t keys;
    byte unsigned  in_bytes[];
    byte unsigned  out_bytes[];
    bit            icv_ok;
    bit            pad_ok;
    bit            compare;
  } packet_t;

  logic clk;
  logic rst_n;
  int cycle;
  int errors;
  int checked;
  string scenario;
  int stall_percent;
  bit reset_test;
  logic builder_rst_n;

  packet_t packets[$];
  byte unsigned memory[PAGES][PAGE_BYTES];
  page_t link_next[PAGES];
  page_t free_pages[$];
  page_t chains[int][$];
  lane_job_t jobs[$];

  mcx_lane_job_if job_if ();
  mcx_link_if link_if ();
  mcx_cell_rd_if rd_if ();
  mcx_cell_wr_if wr_if ();
  mcx_lane_done_if done_if ();

  // Header builder, as dispatch runs it
  logic hdr_valid;
  crypto_ctx_t hdr_ctx;
  pkt_desc_t hdr_desc;
  seq_t hdr_seq;
  logic built_valid;
  lane_job_t built_job;

  mcx_esp_hdr u_hdr (
      .clk      (clk),
      .rst_n    (builder_rst_n),
      .advance  (1'b1),
      .in_valid (hdr_valid),
      .in_ctx   (hdr_ctx),
      .in_desc  (hdr_desc),
      .in_seq   (hdr_seq),
      .out_valid(built_valid),
      .out_job  (built_job)
  );

  mcx_gcm_lane dut (
      .clk  (clk),
      .rst_n(rst_n),
      .lane_job(job_if),
      .link (link_if),
      .rd   (rd_if),
      .wr   (wr_if),
      .lane_done(done_if)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  task automatic fail(string message);
    errors++;
    $display("tb: error at cycle %0d: %s", cycle, message);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $display("tb: watchdog after %0d cycles with %0d of %0d packets checked", cycle, checked,
               packets.size());
      $display("TEST FAILED");
      $finish;
    end
  end

  // Cell reads: one acknowledgement per cycle, data two cycles later
  logic [7:0] ack;
  logic [1:0] resp_valid_pipe;
  logic [2:0] resp_slot_pipe[2];
  logic [CELL_W-1:0] resp_data_pipe[2];

  assign rd_if.req_ack = ack;
  assign rd_if.resp_valid = resp_valid_pipe[1];
  assign rd_if.resp_slot = resp_slot_pipe[1];
  assign rd_if.resp_data = resp_data_pipe[1];

  function automatic logic [CELL_W-1:0] read_cell(page_t page, logic cell_sel);
    logic [CELL_W-1:0] data;
    for (int i = 0; i < CELL_BYTES; i++) data[8*i+:8] = memory[page][CELL_BYTES*cell_sel+i];
    return data;
  endfunction

  always @(posedge clk) begin
    logic [7:0] live;
    int picks[$];
    if (!rst_n) begin
      ack <= '0;
      resp_valid_pipe <= '0;
    end else begin
      picks.delete();
      live = rd_if.req_valid & ~ack;

      // Check the bank one-hot of every slot against its page
      for (int s = 0; s < 8; s++) begin
        logic [BANKS-1:0] expected_bank;
        expected_bank = rd_if.req_valid[s] ?
            BANKS'(1) << cell_bank(rd_if.req_page[s], rd_if.req_cell[s]) : '0;
        if (rd_if.req_bank[s] !== expected_bank) begin
          fail($sformatf(
               "slot %0d asks bank one-hot %b, its page gives %b",
               s,
               rd_if.req_bank[s],
               expected_bank
               ));
        end
      end

      ack <= '0;
      for (int s = 0; s < 8; s++) if (live[s]) picks.push_back(s);
      resp_valid_pipe[1] <= resp_valid_pipe[0];
      resp_slot_pipe[1]  <= resp_slot_pipe[0];
      resp_data_pipe[1]  <= resp_data_pipe[0];
      resp_valid_pipe[0] <= 1'b0;
      if (ack != '0) begin
        for (int s = 0; s < 8; s++) begin
          if (ack[s]) begin
            resp_valid_pipe[0] <= 1'b1;
            resp_slot_pipe[0]  <= 3'(s);
            resp_data_pipe[0]  <= read_cell(rd_if.req_page[s], rd_if.req_cell[s]);
          end
        end
      end
      if (picks.size() != 0 && $urandom_range(99) >= stall_percent) begin
        ack[picks[$urandom_range(picks.size()-1)]] <= 1'b1;
      end
    end
  end

  // Chain walks
  logic [1:0] link_pipe_valid;
  page_t link_pipe_next[2];
  assign link_if.rd_resp_valid = link_pipe_valid[1];
  assign link_if.rd_next = link_pipe_next[1];

  always @(posedge clk) begin
    if (!rst_n) begin
      link_if.rd_ready <= 1'b0;
      link_pipe_valid  <= '0;
    end else begin
      link_pipe_valid[1] <= link_pipe_valid[0];
      link_pipe_next[1]  <= link_pipe_next[0];
      link_pipe_valid[0] <= link_if.rd_valid && link_if.rd_ready;
      link_pipe_next[0]  <= link_next[link_if.rd_page];
      link_if.rd_ready   <= $urandom_range(99) >= stall_percent;
    end
  end

  // Cell writes into the buffer model
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_if.ready <= 1'b0;
    end else begin
      if (wr_if.valid && wr_if.ready) begin
        for (int i = 0; i < CELL_BYTES; i++) begin
          memory[wr_if.page][CELL_BYTES*wr_if.cell_sel+i] = wr_if.data[8*i+:8];
        end
      end
      wr_if.ready <= $urandom_range(99) >= stall_percent;
    end
  end

  // Results, checked against the expected frame in the written pages
  int done_count;
  int first_accept;
  int last_done;
  int total_blocks;
  int outstanding_blocks;

  // Packets checked by suite, AES then ChaCha20-Poly1305, and those among them with a forged ICV
  int suite_checked[2];
  int forged_checked[2];

  function automatic int job_blocks(int index);
    return (int'(jobs[index].length) + 15) / 16;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      done_if.done_ready <= 1'b0;
      outstanding_blocks = 0;
    end else begin
      // The lane reports the blocks of accepted jobs it has not finished, saturated at 255
      if (int'(job_if.queued_blocks) > (outstanding_blocks > 255 ? 255 : outstanding_blocks))
        fail($sformatf(
             "lane reports %0d queued blocks, at most %0d are outstanding",
             job_if.queued_blocks,
             outstanding_blocks
             ));
      if (done_if.done_valid && done_if.done_ready) begin
        last_done = cycle;
        outstanding_blocks -= job_blocks(done_count);
        check_done(done_if.done);
      end
      if (job_if.valid && job_if.ready) outstanding_blocks += (int'(job_if.job.length) + 15) / 16;
      if (job_if.valid && job_if.ready && first_accept < 0) first_accept = cycle;
      done_if.done_ready <= $urandom_range(99) >= stall_percent;
    end
  end

  task automatic check_done(lane_done_t result);
    int index;
    int mismatches;
    page_t chain[$];
    index = int'(result.tag);
    if (index != done_count % TAGS)
      fail($sformatf("done for tag %0d, expected %0d", index, done_count % TAGS));
    index = done_count;
    done_count++;
    chain = chains[index];
    if (packets[index].compare &&
        result.out_length != pkt_len_t'(packets[index].out_bytes.size())) begin
      fail($sformatf(
           "packet %0d: length %0d, expected %0d",
           index,
           result.out_length,
           packets[index].out_bytes.size()
           ));
    end
    if (result.icv_ok != packets[index].icv_ok || result.pad_ok != packets[index].pad_ok) begin
      fail($sformatf("packet %0d: icv_ok %0b pad_ok %0b", index, result.icv_ok, result.pad_ok));
    end
    if (result.tail != chain[chain.size()-1]) fail($sformatf("packet %0d: wrong tail", index));
    mismatches = 0;
    foreach (packets[index].out_bytes[i]) begin
      byte unsigned seen;
      if (!packets[index].compare) break;
      seen = memory[chain[i/PAGE_BYTES]][i%PAGE_BYTES];
      if (seen != packets[index].out_bytes[i]) begin
        if (mismatches < 4) begin
          fail($sformatf(
               "packet %0d byte %0d: %02x, expected %02x",
               index,
               i,
               seen,
               packets[index].out_bytes[i]
               ));
        end
        mismatches++;
      end
    end
    foreach (chain[p]) free_pages.push_back(chain[p]);
    suite_checked[packets[index].ctx.cfg.suite==SUITE_CHACHA]++;
    if (!packets[index].icv_ok) forged_checked[packets[index].ctx.cfg.suite==SUITE_CHACHA]++;
    checked++;
    if (checked % 10 == 0) $display("tb: %0d packets checked at cycle %0d", checked, cycle);
  endtask

  // A jumbo stream without stalls must keep the lane near one block per cycle
  task automatic check_rate();
    real rate;
    foreach (packets[i]) total_blocks += (packets[i].in_bytes.size() + 15) / 16;
    rate = real'(total_blocks) / real'(last_done - first_accept + 1);
    $display("tb: %0d input blocks in %0d cycles, %0.3f blocks per cycle", total_blocks,
             last_done - first_accept + 1, rate);
    if (stall_percent == 0 && scenario.substr(
            scenario.len() - 5, scenario.len() - 1
        ) == "jumbo" && rate < 0.95) begin
      fail($sformatf("lane rate %0.3f blocks per cycle is below 0.95", rate));
    end
  endtask

  function automatic bit contains(string text, string word);
    for (int i = 0; i + word.len() <= text.len(); i++) begin
      if (text.substr(i, i + word.len() - 1) == word) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A mixed scenario must have checked packets of both suites, and forged ChaCha20 ICVs where
  // it forges any
  task automatic check_suites();
    $display("tb: %0d AES and %0d ChaCha20-Poly1305 packets checked, %0d and %0d with a forged ICV",
             suite_checked[0], suite_checked[1], forged_checked[0], forged_checked[1]);
    if (!contains(scenario, "chacha")) return;
    if (suite_checked[0] == 0 || suite_checked[1] == 0) fail("the scenario did not mix the suites");
    if (contains(scenario, "errors") && forged_checked[1] == 0)
      fail("no ChaCha20-Poly1305 packet with a forged ICV was checked");
  endtask

  // Read the generated packets
  function automatic logic [127:0] read_word(int fd);
    logic [127:0] word;
    if ($fscanf(fd, "%h", word) != 1) word = 'x;
    return word;
  endfunction

  task automatic read_bytes(int fd, output byte unsigned bytes[]);
    int length;
    logic [127:0] word;
    void'($fscanf(fd, "%d", length));
    bytes = new[length];
    for (int w = 0; w < (length + WORD_BYTES - 1) / WORD_BYTES; w++) begin
      word = read_word(fd);
      for (int i = 0; i < WORD_BYTES; i++) begin
        if (w * WORD_BYTES + i < length) bytes[w*WORD_BYTES+i] = word[8*i+:8];
      end
    end
  endtask

  task automatic load_packets(int seed);
    string path;
    string kind;
    int fd;
    int code;
    packet_t packet;
    path = $sformatf("dv/tests/cases/esp/%s_%0d.txt", scenario, seed);
    code = $system(
        $sformatf(
            "python3 dv/esp/gen_packets.py --scenario %s --seed %0d --out %s", scenario, seed, path
        )
    );
    if (code != 0) begin
      fail($sformatf("packet generator exited with %0d", code));
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return;
    end
    forever begin
      if ($fscanf(fd, "%s", kind) != 1) begin
        fail("packet file ends without its end line");
        break;
      end
      if (kind == "E") break;
      if (kind == "P") begin
        int value[16];
        logic [31:0] spi;
        logic [31:0] salt;
        logic [63:0] seq;
        logic [127:0] source;
        logic [127:0] destination;
        logic [63:0] iv;
        logic [15:0] adjust;
        packet.ctx = '0;
        packet.desc = '0;
        packet.seq = '0;
        packet.keys = '0;
        code = $fscanf(
            fd,
            "%d %d %d %d %d %h %h %h %d %d %d %d",
            value[0],
            value[1],
            value[2],
            value[3],
            value[4],
            spi,
            salt,
            seq,
            value[5],
            value[6],
            value[7],
            value[8]
        );
        source = read_word(fd);
        destination = read_word(fd);
        code = $fscanf(
            fd,
            "%d %d %d %d %d %d %h %h",
            value[9],
            value[10],
            value[11],
            value[12],
            value[13],
            value[14],
            iv,
            adjust
        );
        packet.ctx.cfg.valid = 1'b1;
        packet.ctx.cfg.dir = dir_e'(value[0]);
        packet.ctx.cfg.mode = mode_e'(value[1]);
        packet.ctx.cfg.suite = suite_e'(value[2]);
        packet.ctx.cfg.esn = value[3][0];
        packet.ctx.cfg.natt = value[4][0];
        packet.ctx.cfg.spi = spi;
        packet.ctx.cfg.salt = salt;
        packet.ctx.cfg.ttl = 8'(value[5]);
        packet.ctx.cfg.dscp = 6'(value[6]);
        packet.ctx.cfg.udp_src_port = 16'(value[7]);
        packet.ctx.cfg.udp_dst_port = 16'(value[8]);
        packet.ctx.cfg.tunnel_src = source;
        packet.ctx.cfg.tunnel_dst = destination;
        packet.seq = seq;
        packet.desc.l3 = l3_e'(value[9]);
        packet.desc.l3_offset = offset_t'(value[10]);
        packet.desc.insert_offset = offset_t'(value[11]);
        packet.desc.payload_offset = offset_t'(value[12]);
        packet.desc.next_header_offset = offset_t'(value[13]);
        packet.desc.ecn = 2'(value[14]);
        packet.desc.iv = iv;
        packet.desc.dst_adjust = adjust;
      end else if (kind == "K") begin
        int flag;
        code = $fscanf(fd, "%d", flag);
        packet.keys.aes256 = flag != 0;
        for (int r = 0; r < AES_ROUND_KEYS; r++) packet.keys.round_keys[r] = read_word(fd);
        for (int p = 0; p < H_POWERS; p++) packet.keys.h_powers[p] = read_word(fd);
      end else if (kind == "I") begin
        read_bytes(fd, packet.in_bytes);
      end else if (kind == "O") begin
        read_bytes(fd, packet.out_bytes);
      end else if (kind == "R") begin
        int icv_flag;
        int pad_flag;
        int compare_flag;
        code = $fscanf(fd, "%d %d %d", icv_flag, pad_flag, compare_flag);
        packet.icv_ok = icv_flag != 0;
        packet.pad_ok = pad_flag != 0;
        packet.compare = compare_flag != 0;
        packets.push_back(packet);
      end else begin
        fail({"unknown line ", kind});
        break;
      end
    end
    $fclose(fd);
    $display("tb: %0d packets from %s", packets.size(), path);
  endtask

  // Store a packet into free pages, linked with room for the ESP growth
  task automatic store(int index);
    int length;
    int pages;
    page_t chain[$];
    length = packets[index].in_bytes.size();
    pages  = (length + GROWTH_BYTES + PAGE_BYTES - 1) / PAGE_BYTES;
    if (free_pages.size() < pages) begin
      fail("the buffer model has too few pages for the scenario");
      return;
    end
    free_pages.shuffle();
    for (int p = 0; p < pages; p++) chain.push_back(free_pages.pop_front());
    for (int p = 0; p + 1 < pages; p++) link_next[chain[p]] = chain[p+1];
    link_next[chain[pages-1]] = chain[0];
    foreach (packets[index].in_bytes[i]) begin
      memory[chain[i/PAGE_BYTES]][i%PAGE_BYTES] = packets[index].in_bytes[i];
    end
    chains[index] = chain;
    packets[index].desc.pkt.head = chain[0];
    packets[index].desc.pkt.pages = PAGE_COUNT_W'(pages);
    packets[index].desc.pkt.length = pkt_len_t'(length);
  endtask

  // Build every job in the header builder up front, one per cycle, as dispatch would
  task automatic prepare_all();
    int built;
    foreach (packets[index]) store(index);
    built = 0;
    fork
      foreach (packets[index]) begin
        hdr_valid <= 1'b1;
        hdr_ctx   <= packets[index].ctx;
        hdr_desc  <= packets[index].desc;
        hdr_seq   <= packets[index].seq;
        @(posedge clk);
      end
      while (built < packets.size()) begin
        @(posedge clk);
        if (built_valid) begin
          lane_job_t job;
          job = built_job;
          job.tag = tag_t'(built);
          job.key_slot = KEY_SLOT_W'(built);
          job.key_load = 1'b1;
          jobs.push_back(job);
          built++;
        end
      end
    join_any
    hdr_valid <= 1'b0;
    wait fork;
  endtask

  // Offer jobs back to back from the next edge, each until the lane takes it
  task automatic offer_from(int start);
    for (int index = start; index < packets.size(); index++) begin
      job_if.valid <= 1'b1;
      job_if.job   <= jobs[index];
      job_if.keys  <= packets[index].keys;
      @(posedge clk);
      while (!job_if.ready) @(posedge clk);
    end
    job_if.valid <= 1'b0;
  endtask

  // Reset the lane with packets in flight, restore the unfinished packets and send them again,
  // the first one offered in the first cycle out of reset
  task automatic reset_in_traffic();
    int restart;
    fork
      offer_from(0);
      begin
        wait (checked >= packets.size() / 3);
        repeat ($urandom_range(30)) @(posedge clk);
      end
    join_any
    disable fork;
    $display("tb: reset at cycle %0d with %0d packets checked", cycle, checked);
    rst_n <= 1'b0;
    job_if.valid <= 1'b0;
    @(posedge clk);
    restart = checked;
    for (int index = restart; index < packets.size(); index++) begin
      foreach (packets[index].in_bytes[i]) begin
        memory[chains[index][i/PAGE_BYTES]][i%PAGE_BYTES] = packets[index].in_bytes[i];
      end
    end
    done_count = restart;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    offer_from(restart);
  endtask

  initial begin
    int seed;
    errors = 0;
    checked = 0;
    done_count = 0;
    first_accept = -1;
    last_done = 0;
    total_blocks = 0;
    suite_checked = '{0, 0};
    forged_checked = '{0, 0};
    cycle = 0;
    rst_n = 1'b0;
    hdr_valid = 1'b0;
    job_if.valid = 1'b0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "out_tunnel";
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 20;
    reset_test = $test$plusargs("reset");
    builder_rst_n = 1'b0;
    for (int p = 0; p < PAGES; p++) free_pages.push_back(page_t'(p));
    seed = int'($urandom_range(999999));
    $display("tb: scenario %s, packet seed %0d, stall %0d%%", scenario, seed, stall_percent);
    load_packets(seed);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    builder_rst_n <= 1'b1;
    if (errors == 0) begin
      prepare_all();
      if (reset_test) reset_in_traffic();
      else offer_from(0);
      while (checked < packets.size() && errors == 0) @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (done_if.done_valid) fail("result after the last packet");
    if (job_if.queued_blocks != '0)
      fail($sformatf("lane reports %0d queued blocks after the last result", job_if.queued_blocks));
    check_rate();
    check_suites();
    $display("tb: %0d of %0d packets checked, %0d errors", checked, packets.size(), errors);
    if (errors == 0 && checked == packets.size() && packets.size() != 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
