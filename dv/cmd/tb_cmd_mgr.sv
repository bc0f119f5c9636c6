// Command manager testbench

module tb_cmd_mgr;
  import mcx_pkg::*;

  localparam int unsigned RING_W = 17;
  localparam int unsigned KEYS = 16;
  localparam logic [AXI_ADDR_W-1:0] CMD_BASE = 64'h0000_0001_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] CPL_BASE = 64'h0000_0001_0010_0000;
  localparam logic [7:0] FULL_SPI_MARK = 8'hfe;
  localparam byte unsigned CPL_MARK = 8'hee;

  typedef byte unsigned record_t[CMD_RECORD_BYTES];

  typedef struct {
    cache_op_e    op;
    tenant_t      tenant;
    sa_t          sa;
    crypto_ctx_t  ctx;
    logic         check_ctx;
    logic         inject_error;
    logic [255:0] record_key;
  } cache_call_t;

  typedef struct {
    logic    delete;
    tenant_t tenant;
    spi_t    spi;
    sa_t     sa;
  } spi_call_t;

  typedef struct {
    tenant_t     tenant;
    tenant_cfg_t cfg;
  } tenant_call_t;

  typedef struct {
    record_t                bytes;
    cmd_status_e            status;
    logic [COUNTERS*64-1:0] counters;
    logic                   fetch_failed;
    logic                   no_schedule;
  } command_t;

  typedef struct {
    logic    by_tenant;
    slot_t   slot;
    tenant_t tenant;
    dir_e    dir;
  } stats_call_t;

  // Predicted state, written from the specification
  typedef struct {
    logic [15:0] base;
    logic [15:0] count;
    logic [10:0] min;
  } tenant_entry_t;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;
  int unsigned watchdog;
  string test;

  global_cfg_t cfg;
  logic engine_ready;
  logic [RING_W-1:0] cmd_prod;
  logic [RING_W-1:0] cmd_cons;
  logic [RING_W-1:0] cpl_cons;
  logic [RING_W-1:0] cpl_prod;
  logic busy;
  logic mem_error;
  logic [TENANTS-1:0][DIRS-1:0][15:0] admitted_count;
  logic [TENANTS-1:0][DIRS-1:0][15:0] looked_up_count;

  mcx_mem_rd_if fill_rd ();
  mcx_mem_rd_if cmd_rd ();
  mcx_mem_wr_if wb_wr ();
  mcx_mem_wr_if cmd_wr ();
  mcx_mem_wr_if event_wr ();
  mcx_mem_wr_if lease_wr ();
  mcx_cache_cmd_if cache ();
  mcx_spi_cmd_if spi ();
  mcx_tenant_cfg_if tenant_cfg ();
  mcx_stats_rd_if stats ();
  logic flush_valid;
  tenant_t flush_tenant;
  logic flush_drained;
  logic flush_unlooked_valid;
  tenant_t flush_unlooked_tenant;
  dir_e flush_unlooked_dir;

  mcx_cmd_mgr dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg                  (cfg),
      .engine_ready         (engine_ready),
      .cmd_prod             (cmd_prod),
      .cmd_cons             (cmd_cons),
      .cpl_cons             (cpl_cons),
      .cpl_prod             (cpl_prod),
      .busy                 (busy),
      .cmd_rd               (cmd_rd),
      .cpl_wr               (cmd_wr),
      .cache                (cache),
      .spi                  (spi),
      .tenant_cfg           (tenant_cfg),
      .stats                (stats),
      .flush_valid          (flush_valid),
      .flush_tenant         (flush_tenant),
      .flush_drained        (flush_drained),
      .flush_unlooked_valid (flush_unlooked_valid),
      .flush_unlooked_tenant(flush_unlooked_tenant),
      .flush_unlooked_dir   (flush_unlooked_dir),
      .admitted_count       (admitted_count),
      .looked_up_count      (looked_up_count)
  );

  // Memory port with the other clients idle
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  assign fill_rd.req_valid = 1'b0;
  assign fill_rd.resp_ready = 1'b1;
  assign wb_wr.req_valid = 1'b0;
  assign wb_wr.data_valid = 1'b0;
  assign event_wr.req_valid = 1'b0;
  assign event_wr.data_valid = 1'b0;
  assign lease_wr.req_valid = 1'b0;
  assign lease_wr.data_valid = 1'b0;

  mcx_axi_master u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .fill_rd      (fill_rd),
      .cmd_rd       (cmd_rd),
      .wb_wr        (wb_wr),
      .cmd_wr       (cmd_wr),
      .event_wr     (event_wr),
      .lease_wr     (lease_wr),
      .mem_error    (mem_error),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready)
  );

  tb_axi_mem mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .wvalid (wvalid),
      .wready (wready),
      .bid    (bid),
      .bresp  (bresp),
      .bvalid (bvalid),
      .bready (bready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast),
      .rvalid (rvalid),
      .rready (rready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Key vectors from the cryptography package, read at test time
  logic key_aes256[KEYS];
  logic [255:0] key_value[KEYS];
  logic [AES_ROUND_KEYS-1:0][127:0] key_rounds[KEYS];
  logic [H_POWERS-1:0][127:0] key_powers[KEYS];

  // Prediction model
  tenant_entry_t tenants[TENANTS];
  int unsigned min_total;
  logic sa_valid[sa_t];
  crypto_ctx_t sa_ctx[sa_t];
  sa_t spi_owner[logic [TENANT_W+31:0]];
  command_t commands[$];
  cache_call_t expected_cache[$];
  spi_call_t expected_spi[$];
  tenant_call_t expected_tenant[$];
  stats_call_t expected_stats[$];
  stats_call_t seen_stats[$];
  logic [DIRS-1:0][15:0] unlooked[TENANTS];
  int unsigned flushes_seen;

  // Memory faults: a command ring slot and a completion ring slot that answer with errors, and
  // the rates at which the cache answers LOCK, the delete write-back and FLUSH with MEM_ERROR
  int fetch_error_slot;
  int cpl_error_slot;
  int lock_error_percent;
  int drain_error_percent;
  int flush_error_percent;
  int unsigned injected[cache_op_e];
  int unsigned fetch_failures;
  int unsigned cpl_failures;
  int unsigned fetch_reads;
  int unsigned cpl_writes;
  int unsigned mem_error_pulses;

  // Share of SA_ADDs that are ChaCha20-Poly1305, and of SA_ADDs and SA_UPDATEs whose suite byte
  // is refused or ignored
  int chacha_percent;
  int odd_suite_percent;

  // Memory faults are injected
  logic mem_errors;

  // Key bytes 0 to 15 of an AES-128 command hold the pattern 0xa0 to 0xaf instead of random bytes
  logic fixed_key_pad;

  // Cycles the driver may wait between doorbells, and the cache model before it answers
  int unsigned doorbell_gap;
  int unsigned cache_delay_max;

  // Observations
  cache_call_t seen_cache[$];
  spi_call_t seen_spi[$];
  tenant_call_t seen_tenant[$];
  int unsigned completions_checked;
  int unsigned commands_written;
  int unsigned status_counts[int];

  // Unit models
  logic model_valid[sa_t];
  crypto_ctx_t model_ctx[sa_t];
  sa_t model_spi[logic [TENANT_W+31:0]];
  logic [DIRS-1:0][15:0] deliver_admitted;
  logic deliver_waits;
  logic locked;

  function automatic void load_keys(int seed);
    string path;
    string kind;
    int fd;
    int flag;
    logic [127:0] word;
    path = $sformatf("dv/tests/cases/cmd/keys_%0d.txt", seed);
    if ($system(
            $sformatf(
                "python3 dv/lane/gen_vectors.py --scenario keys --seed %0d --out %s", seed, path
            )
        ) != 0) begin
      fail("key vector generator failed");
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"cannot open ", path});
      return;
    end
    for (int k = 0; k < KEYS; k++) begin
      if ($fscanf(fd, "%s %d %h", kind, flag, key_value[k]) != 3 || kind != "X") begin
        fail("key vector file is short");
        break;
      end
      key_aes256[k] = flag != 0;

      // Scan into a plain word, because Verilator drops a scan into an element of a packed array
      for (int r = 0; r < AES_ROUND_KEYS; r++) begin
        void'($fscanf(fd, "%h", word));
        key_rounds[k][r] = word;
      end
      for (int p = 0; p < H_POWERS; p++) begin
        void'($fscanf(fd, "%h", word));
        key_powers[k][p] = word;
      end
    end
    $fclose(fd);
  endfunction

  // Suite byte rules of the specification, written apart from the RTL decode
  function automatic logic suite_refused(logic [7:0] suite_mode);
    return suite_mode[7:5] != 3'd0 || (suite_mode[4] && suite_mode[1:0] != 2'd0);
  endfunction

  function automatic suite_e suite_of(logic [7:0] suite_mode);
    return suite_mode[4] ? SUITE_CHACHA : suite_e'(suite_mode[1:0]);
  endfunction

  // Suite byte with reserved bits set or with the ChaCha20 bit beside an AES code
  function automatic logic [7:0] odd_suite_byte(logic [7:0] suite_mode);
    if ($urandom_range(1)) return suite_mode | 8'(1 << $urandom_range(7, 5));
    return suite_mode | 8'h10 | 8'($urandom_range(3, 1));
  endfunction

  function automatic logic draw_chacha();
    return chacha_percent > 0 && $urandom_range(99) < chacha_percent;
  endfunction

  function automatic int draw_key(logic aes256);
    int k;
    do k = $urandom_range(KEYS - 1); while (key_aes256[k] != aes256);
    return k;
  endfunction

  // Record byte helpers, integers little-endian and byte strings in order
  function automatic void put_int(ref record_t bytes, input int offset, input int size,
                                  input logic [63:0] value);
    for (int i = 0; i < size; i++) bytes[offset+i] = value[8*i+:8];
  endfunction

  function automatic void put_string(ref record_t bytes, input int offset, input int size,
                                     input logic [255:0] value);
    for (int i = 0; i < size; i++) bytes[offset+i] = value[255-8*i-:8];
  endfunction

  function automatic logic [127:0] get_string(ref record_t bytes, input int offset);
    logic [127:0] value;
    for (int i = 0; i < 16; i++) value[127-8*i-:8] = bytes[offset+i];
    return value;
  endfunction

  function automatic logic [63:0] get_int(ref record_t bytes, input int offset, input int size);
    logic [63:0] value = '0;
    for (int i = 0; i < size; i++) value[8*i+:8] = bytes[offset+i];
    return value;
  endfunction

  function automatic record_t header(opcode_e opcode, int tenant, int sa);
    record_t bytes;
    foreach (bytes[i]) bytes[i] = 8'h00;
    bytes[CMD_OFF_OPCODE] = opcode;
    bytes[CMD_OFF_TENANT] = 8'(tenant);
    put_int(bytes, CMD_OFF_COOKIE, 4, $urandom());
    put_int(bytes, CMD_OFF_SA, 2, sa);
    return bytes;
  endfunction

  // Crypto context that the command must install, from the record and the key vector. A
  // ChaCha20-Poly1305 key sits in round keys 0 and 1, with no other round key and no H power.
  function automatic crypto_ctx_t keyed_ctx(crypto_ctx_t base, ref record_t bytes, input int k);
    crypto_ctx_t ctx = base;
    ctx.cfg.salt = get_string(bytes, CMD_OFF_SALT) [127:96];
    ctx.cfg.udp_src_port = 16'(get_int(bytes, CMD_OFF_UDP_SRC, 2));
    ctx.cfg.udp_dst_port = 16'(get_int(bytes, CMD_OFF_UDP_DST, 2));
    ctx.cfg.ttl = bytes[CMD_OFF_TTL];
    ctx.cfg.dscp = bytes[CMD_OFF_DSCP][5:0];
    ctx.cfg.tunnel_src = get_string(bytes, CMD_OFF_TUNNEL_SRC);
    ctx.cfg.tunnel_dst = get_string(bytes, CMD_OFF_TUNNEL_DST);
    if (base.cfg.suite == SUITE_CHACHA) begin
      ctx.round_keys = '0;
      ctx.round_keys[0] = get_string(bytes, CMD_OFF_KEY);
      ctx.round_keys[1] = get_string(bytes, CMD_OFF_KEY + 16);
      ctx.h_powers = '0;
    end else begin
      ctx.round_keys = key_rounds[k];
      ctx.h_powers   = key_powers[k];
    end

    ctx.limits.bytes_soft   = get_int(bytes, CMD_OFF_LIFE_BYTES_SOFT, 8);
    ctx.limits.bytes_hard   = get_int(bytes, CMD_OFF_LIFE_BYTES_HARD, 8);
    ctx.limits.packets_soft = get_int(bytes, CMD_OFF_LIFE_PKTS_SOFT, 8);
    ctx.limits.packets_hard = get_int(bytes, CMD_OFF_LIFE_PKTS_HARD, 8);
    return ctx;
  endfunction

  // Key field of the record, from the command: an AES-128 key and 16 zero bytes, or all 32 bytes
  function automatic logic [255:0] record_key(ref record_t bytes, input suite_e suite);
    if (suite inside {SUITE_GCM128, SUITE_GMAC128}) begin
      return {get_string(bytes, CMD_OFF_KEY + 16), 128'h0};
    end
    return {get_string(bytes, CMD_OFF_KEY), get_string(bytes, CMD_OFF_KEY + 16)};
  endfunction

  // Bytes that an AES-128 key leaves unused in front of it
  function automatic logic [127:0] key_pad();
    logic [127:0] pad;
    for (int i = 0; i < 16; i++) pad[127-8*i-:8] = fixed_key_pad ? 8'(8'ha0 + i) : 8'($urandom());
    return pad;
  endfunction

  // A negative key index draws a random ChaCha20 key. An AES-128 key goes in key bytes 16 to 31.
  function automatic void fill_keyed_fields(ref record_t bytes, input int k);
    logic [255:0] chacha_key;
    if (k < 0) begin
      for (int w = 0; w < 8; w++) chacha_key[32*w+:32] = $urandom();
      put_string(bytes, CMD_OFF_KEY, 32, chacha_key);
    end else if (key_aes256[k]) begin
      put_string(bytes, CMD_OFF_KEY, 32, key_value[k]);
    end else begin
      put_string(bytes, CMD_OFF_KEY, 32, {key_pad(), key_value[k][255:128]});
    end
    put_int(bytes, CMD_OFF_SALT, 4, $urandom());
    put_int(bytes, CMD_OFF_UDP_SRC, 2, $urandom());
    put_int(bytes, CMD_OFF_UDP_DST, 2, 4500);
    for (int i = 0; i < 4; i++)
    put_int(bytes, CMD_OFF_LIFE_BYTES_SOFT + 8 * i, 8, {$urandom(), $urandom()});
    put_string(bytes, CMD_OFF_TUNNEL_SRC, 16, {
               $urandom(), $urandom(), $urandom(), $urandom(), 128'h0});
    put_string(bytes, CMD_OFF_TUNNEL_DST, 16, {
               $urandom(), $urandom(), $urandom(), $urandom(), 128'h0});
    bytes[CMD_OFF_TTL]  = 8'($urandom());
    bytes[CMD_OFF_DSCP] = 8'($urandom_range(63));
  endfunction

  function automatic void expect_cache(cache_op_e op, int tenant, int sa);
    cache_call_t call;
    call.op = op;
    call.tenant = tenant_t'(tenant);
    call.sa = sa_t'(sa);
    call.ctx = '0;
    call.check_ctx = 1'b0;
    call.inject_error = 1'b0;
    call.record_key = '0;
    expected_cache.push_back(call);
  endfunction

  function automatic void expect_write(cache_op_e op, int tenant, int sa, crypto_ctx_t ctx,
                                       ref record_t bytes);
    expect_cache(op, tenant, sa);
    expected_cache[expected_cache.size()-1].ctx = ctx;
    expected_cache[expected_cache.size()-1].check_ctx = 1'b1;
    expected_cache[expected_cache.size()-1].record_key = record_key(bytes, ctx.cfg.suite);
  endfunction

  function automatic void expect_spi(logic delete, int tenant, spi_t spi_value, int sa);
    expected_spi.push_back('{delete, tenant_t'(tenant), spi_value, sa_t'(sa)});
  endfunction

  function automatic logic in_range(int tenant, int sa);
    return sa >= tenants[tenant].base && sa < tenants[tenant].base + tenants[tenant].count;
  endfunction

  function automatic void add_command(record_t bytes, cmd_status_e status,
                                      logic [COUNTERS*64-1:0] counters = '0,
                                      logic no_schedule = 1'b0);
    commands.push_back('{bytes, status, counters, 1'b0, no_schedule});
  endfunction

  // A command in the failing ring slot is read with an error response and completes with
  // MEM_ERROR whatever its record holds
  function automatic logic fetch_lost(record_t bytes);
    if (fetch_error_slot < 0 || commands.size() % (1 << cfg.cmd_size_log2) != fetch_error_slot) begin
      return 1'b0;
    end
    commands.push_back('{bytes, STATUS_MEM_ERROR, '0, 1'b1, 1'b0});
    return 1'b1;
  endfunction

  // Make the cache answer the request just expected with MEM_ERROR, at the given rate
  function automatic logic fail_last_call(int percent);
    if ($urandom_range(99) >= percent) return 1'b0;
    expected_cache[expected_cache.size()-1].inject_error = 1'b1;
    return 1'b1;
  endfunction

  // Slot the cache model gives an SA, and the counters the statistics model holds
  function automatic slot_t slot_of(int sa);
    return slot_t'((sa * 37 + 5) % SLOTS);
  endfunction

  function automatic logic [COUNTERS*64-1:0] counters_of(stats_call_t call);
    logic [COUNTERS*64-1:0] value;
    for (int i = 0; i < COUNTERS; i++) begin
      value[64*i+:64] = {
        8'(i),
        7'h0,
        call.by_tenant,
        16'(call.by_tenant ? {call.tenant, call.dir} : call.slot),
        32'h9e3779b9 * 32'(i + 1)
      };
    end
    return value;
  endfunction

  // STATS_READ by tenant and direction, or by SA under a lock of its line
  function automatic void stats_read(int tenant, int sa, logic by_tenant, dir_e dir);
    record_t bytes = header(OP_STATS_READ, tenant, sa);
    cmd_status_e status = STATUS_OK;
    stats_call_t call;
    logic [COUNTERS*64-1:0] counters = '0;
    bytes[CMD_OFF_FLAGS] = 8'({by_tenant, 2'b00, dir});
    if (fetch_lost(bytes)) return;
    call = '{
        by_tenant,
        by_tenant ? slot_t'(0) : slot_of(sa),
        tenant_t'(tenant),
        by_tenant ? dir : DIR_OUT
    };
    if (by_tenant) begin
      if (tenant >= TENANTS) status = STATUS_BAD_FIELD;
    end else if (tenant >= TENANTS || sa >= SA_COUNT) begin
      status = STATUS_BAD_FIELD;
    end else if (!in_range(tenant, sa)) begin
      status = STATUS_OWNERSHIP;
    end else begin
      expect_cache(CACHE_OP_LOCK, tenant, sa);
      if (fail_last_call(lock_error_percent)) status = STATUS_MEM_ERROR;
      else if (!sa_valid.exists(sa) || !sa_valid[sa]) status = STATUS_NO_SA;
      else if (sa_ctx[sa].cfg.tenant != tenant) status = STATUS_OWNERSHIP;
      expect_cache(CACHE_OP_UNLOCK, tenant, sa);
    end
    if (status == STATUS_OK) begin
      call.dir = dir;
      expected_stats.push_back(call);
      counters = counters_of(call);
    end
    add_command(bytes, status, counters);
  endfunction

  function automatic void flush(int tenant, int sa);
    record_t bytes = header(OP_FLUSH, tenant, sa);
    if (fetch_lost(bytes)) return;
    if (tenant >= TENANTS) begin
      add_command(bytes, STATUS_BAD_FIELD);
    end else begin
      expect_cache(CACHE_OP_FLUSH, tenant, sa);
      add_command(bytes, fail_last_call(flush_error_percent) ? STATUS_MEM_ERROR : STATUS_OK);
    end
  endfunction

  // TENANT_SET and its predicted outcome
  function automatic void tenant_set(int tenant, int base, int count, int min, int weight = 1,
                                     int default_action = 1, int mshr_cap = 4);
    record_t bytes = header(OP_TENANT_SET, tenant, 0);
    cmd_status_e status = STATUS_OK;
    tenant_cfg_t expected = '0;
    bit split = 1'($urandom_range(1));
    bytes[TCMD_OFF_WEIGHT] = 8'(weight);
    bytes[TCMD_OFF_DEFAULT] = 8'(default_action);
    bytes[TCMD_OFF_RATE_ENABLE] = 8'($urandom_range(1));
    bytes[TCMD_OFF_MSHR_CAP] = 8'(mshr_cap);
    put_int(bytes, TCMD_OFF_RATE, 4, $urandom_range(65535));
    put_int(bytes, TCMD_OFF_BURST, 4, $urandom_range(24'hff_ffff));
    put_int(bytes, TCMD_OFF_BUF_MIN, 4, min | int'(split) << TCMD_BUF_MIN_SPLIT_BIT);
    put_int(bytes, TCMD_OFF_BUF_QUOTA, 4, $urandom_range(2047));
    put_int(bytes, TCMD_OFF_SA_BASE, 2, base);
    put_int(bytes, TCMD_OFF_SA_COUNT, 2, count);
    put_int(bytes, TCMD_OFF_OCCUPANCY_CAP, 2, $urandom_range(2047));
    if (fetch_lost(bytes)) return;
    if (tenant >= TENANTS || weight == 0 || default_action > 2 || mshr_cap == 0 ||
        mshr_cap > MSHRS ||
        base + count > SA_COUNT) begin
      status = STATUS_BAD_FIELD;
    end else if (min_total - tenants[tenant].min + min + 2 * RESERVE_RESET > PAGES) begin
      status = STATUS_BAD_CONFIG;
    end else begin
      min_total = min_total - tenants[tenant].min + min;
      tenants[tenant] = '{16'(base), 16'(count), 11'(min)};
      expected.weight = 8'(weight);
      expected.rate = 16'(get_int(bytes, TCMD_OFF_RATE, 2));
      expected.rate_enable = bytes[TCMD_OFF_RATE_ENABLE][0];
      expected.burst = 24'(get_int(bytes, TCMD_OFF_BURST, 3));
      expected.buf_min_pages = 11'(min);
      expected.buf_min_split = split;
      expected.buf_quota_pages = 11'(get_int(bytes, TCMD_OFF_BUF_QUOTA, 2));
      expected.default_action = default_e'(default_action);
      expected.sa_base = sa_t'(base);
      expected.sa_count = 15'(count);
      expected.mshr_cap = 6'(mshr_cap);
      expected.occupancy_cap = 11'(get_int(bytes, TCMD_OFF_OCCUPANCY_CAP, 2));
      expected_tenant.push_back('{tenant_t'(tenant), expected});
    end
    add_command(bytes, status);
  endfunction

  // SA_ADD and its predicted outcome. A suite of -1 draws one, 0 and 1 give a 128-bit or 256-bit
  // AES key with the GMAC bit given or drawn, and SUITE_CHACHA gives ChaCha20-Poly1305. Extra bits
  // are set in the suite byte.
  function automatic void sa_add(int tenant, int sa, logic inbound, spi_t spi_value,
                                 int window = 64, int mode = 0, int suite = -1,
                                 logic [7:0] extra_bits = 8'h00, int gmac = -1);
    logic chacha = suite == int'(SUITE_CHACHA) || (suite < 0 && draw_chacha());
    logic aes256 = suite < 0 ? 1'($urandom_range(1)) : 1'(suite);
    logic gmac_bit = gmac < 0 ? 1'($urandom_range(1)) : 1'(gmac);
    int k = chacha ? -1 : draw_key(aes256);
    logic no_schedule;
    record_t bytes = header(OP_SA_ADD, tenant, sa);
    cmd_status_e status = STATUS_OK;
    crypto_ctx_t ctx = '0;
    logic fields_bad;
    logic [TENANT_W+31:0] spi_key = {tenant_t'(tenant), spi_value};
    bytes[CMD_OFF_FLAGS] = {5'd0, 1'($urandom_range(1)), 1'($urandom_range(1)), inbound};
    if (chacha) bytes[CMD_OFF_SUITE_MODE] = {3'd0, 1'b1, 2'(mode), 2'd0};
    else bytes[CMD_OFF_SUITE_MODE] = {4'd0, 2'(mode), gmac_bit, aes256};
    if (odd_suite_percent > 0 && $urandom_range(99) < odd_suite_percent) begin
      bytes[CMD_OFF_SUITE_MODE] = odd_suite_byte(bytes[CMD_OFF_SUITE_MODE]);
    end
    bytes[CMD_OFF_SUITE_MODE] |= extra_bits;
    put_int(bytes, CMD_OFF_WINDOW, 2, window);
    put_int(bytes, CMD_OFF_SPI, 4, spi_value);
    fill_keyed_fields(bytes, k);
    if (fetch_lost(bytes)) return;
    fields_bad = spi_value < 256 || mode > 2 || (inbound && (window < 32 || window > 1024)) ||
        suite_refused(bytes[CMD_OFF_SUITE_MODE]);
    no_schedule = bytes[CMD_OFF_SUITE_MODE][4] && !suite_refused(bytes[CMD_OFF_SUITE_MODE]);
    if (tenant >= TENANTS || sa >= SA_COUNT) begin
      status = STATUS_BAD_FIELD;
    end else if (!in_range(tenant, sa)) begin
      status = STATUS_OWNERSHIP;
    end else begin
      expect_cache(CACHE_OP_LOCK, tenant, sa);
      if (fail_last_call(lock_error_percent)) begin
        status = STATUS_MEM_ERROR;
      end else if (sa_valid.exists(sa) && sa_valid[sa] && sa_ctx[sa].cfg.tenant != tenant) begin
        status = STATUS_OWNERSHIP;
      end else if (fields_bad) begin
        status = STATUS_BAD_FIELD;
      end else if (sa_valid.exists(sa) && sa_valid[sa]) begin
        status = STATUS_BAD_CONFIG;
      end else begin
        if (inbound) expect_spi(1'b0, tenant, spi_value, sa);
        if (inbound && spi_owner.exists(spi_key)) begin
          status = STATUS_DUP_SPI;
        end else if (inbound && spi_value[31:24] == FULL_SPI_MARK) begin
          status = STATUS_TABLE_FULL;
        end else begin
          if (inbound) spi_owner[spi_key] = sa_t'(sa);
          ctx.cfg.valid = 1'b1;
          ctx.cfg.epoch = cfg.ctx_epoch;
          ctx.cfg.tenant = tenant_t'(tenant);
          ctx.cfg.dir = dir_e'(inbound);
          ctx.cfg.suite = suite_of(bytes[CMD_OFF_SUITE_MODE]);
          ctx.cfg.mode = mode_e'(mode);
          ctx.cfg.natt = bytes[CMD_OFF_FLAGS][CMD_FLAG_NATT];
          ctx.cfg.esn = bytes[CMD_OFF_FLAGS][CMD_FLAG_ESN];
          ctx.cfg.window = WINDOW_SIZE_W'(window);
          ctx.cfg.spi = spi_value;
          ctx = keyed_ctx(ctx, bytes, k);
          expect_write(CACHE_OP_INSTALL, tenant, sa, ctx, bytes);
          sa_valid[sa] = 1'b1;
          sa_ctx[sa]   = ctx;
        end
      end
      expect_cache(CACHE_OP_UNLOCK, tenant, sa);
    end
    add_command(bytes, status, '0, no_schedule);
  endfunction

  // SA_UPDATE or SA_DELETE and the predicted outcome. An update reads its key for the suite the SA
  // already has and ignores its own suite byte.
  function automatic void sa_change(opcode_e opcode, int tenant, int sa);
    record_t bytes = header(opcode, tenant, sa);
    cmd_status_e status = STATUS_OK;
    int k = 0;
    logic valid_sa = sa_valid.exists(sa) && sa_valid[sa];
    logic chacha_sa = valid_sa && sa_ctx[sa].cfg.suite == SUITE_CHACHA;
    if (opcode == OP_SA_UPDATE) begin
      k = chacha_sa ? -1 : draw_key(valid_sa ? sa_ctx[sa].cfg.suite[0] : 1'b0);
      fill_keyed_fields(bytes, k);
      if (odd_suite_percent > 0 && $urandom_range(99) < odd_suite_percent) begin
        bytes[CMD_OFF_SUITE_MODE] = $urandom_range(1) ? 8'h10 : 8'($urandom());
      end
    end
    if (fetch_lost(bytes)) return;
    if (tenant >= TENANTS || sa >= SA_COUNT) begin
      status = STATUS_BAD_FIELD;
    end else if (!in_range(tenant, sa)) begin
      status = STATUS_OWNERSHIP;
    end else begin
      expect_cache(CACHE_OP_LOCK, tenant, sa);
      if (fail_last_call(lock_error_percent)) begin
        status = STATUS_MEM_ERROR;
      end else if (!sa_valid.exists(sa) || !sa_valid[sa]) begin
        status = STATUS_NO_SA;
      end else if (sa_ctx[sa].cfg.tenant != tenant) begin
        status = STATUS_OWNERSHIP;
      end else if (opcode == OP_SA_UPDATE) begin
        crypto_ctx_t ctx = keyed_ctx(sa_ctx[sa], bytes, k);
        expect_write(CACHE_OP_UPDATE, tenant, sa, ctx, bytes);
        sa_ctx[sa] = ctx;
      end else begin
        logic [TENANT_W+31:0] spi_key = {tenant_t'(tenant), sa_ctx[sa].cfg.spi};
        if (sa_ctx[sa].cfg.dir == DIR_IN) begin
          expect_spi(1'b1, tenant, sa_ctx[sa].cfg.spi, sa);
          spi_owner.delete(spi_key);
        end
        expect_cache(CACHE_OP_DELETE, tenant, sa);
        sa_valid[sa] = 1'b0;
      end
      expect_cache(CACHE_OP_UNLOCK, tenant, sa);
      if (status == STATUS_OK) begin
        expect_cache(CACHE_OP_DRAIN, tenant, sa);

        // A failed write-back of the deleted record fails the command after it took effect
        if (opcode == OP_SA_DELETE && fail_last_call(drain_error_percent)) begin
          status = STATUS_MEM_ERROR;
        end
      end
    end
    add_command(bytes, status, '0, opcode == OP_SA_UPDATE && chacha_sa);
  endfunction

  function automatic void other_command(int kind, int tenant, int sa);
    record_t bytes;
    cmd_status_e status;
    case (kind)
      0: begin
        bytes  = header(OP_NOP, tenant, sa);
        status = STATUS_OK;
      end
      1: begin
        stats_read(tenant, sa, $urandom_range(1), dir_e'($urandom_range(1)));
        return;
      end
      2: begin
        flush(tenant, sa);
        return;
      end
      default: begin
        bytes = header(OP_NOP, tenant, sa);
        bytes[CMD_OFF_OPCODE] = 8'($urandom_range(255, 7));
        status = STATUS_BAD_OPCODE;
      end
    endcase
    if (fetch_lost(bytes)) return;
    add_command(bytes, status);
  endfunction

  // Random mix over eight tenants, each with its own 64-index range
  function automatic void random_commands(int count);
    for (int n = 0; n < count; n++) begin
      int tenant = $urandom_range(7);
      int sa = tenant * 64 + $urandom_range(70);
      int choice = $urandom_range(99);
      if ($urandom_range(19) == 0) tenant = $urandom_range(70);
      if ($urandom_range(29) == 0) sa = $urandom_range(16400);
      if (choice < 40) begin
        logic inbound = $urandom_range(1);
        spi_t spi_value = 32'(256 + $urandom_range(40));
        if ($urandom_range(9) == 0) spi_value = {FULL_SPI_MARK, 24'($urandom())};
        if ($urandom_range(19) == 0) spi_value = $urandom_range(255);
        sa_add(tenant, sa, inbound, spi_value, $urandom_range(9) == 0 ? $urandom_range(2000) : 64,
               $urandom_range(19) == 0 ? 3 : $urandom_range(2));
      end else if (choice < 60) begin
        sa_change(OP_SA_UPDATE, tenant, sa);
      end else if (choice < 80) begin
        sa_change(OP_SA_DELETE, tenant, sa);
      end else if (choice < 85) begin
        tenant_set(tenant, tenant * 64, 64, $urandom_range(40), $urandom_range(9) == 0 ? 0 : 3);
      end else begin
        other_command($urandom_range(3), tenant, sa);
      end
    end
  endfunction

  // Set-up: ranges, then validation cases
  function automatic void tenant_commands();
    for (int t = 0; t < 8; t++) tenant_set(t, t * 64, 64, 10 * t);
    tenant_set(8, 0, 128, 5);
    tenant_set(9, 16000, 385, 1);
    tenant_set(9, 16000, 384, 1);
    tenant_set(10, 0, 0, 900);
    tenant_set(10, 0, 0, 600);
    tenant_set(11, 0, 0, 0, 0);
    tenant_set(11, 0, 0, 0, 1, 3);
    tenant_set(11, 0, 0, 0, 1, 2, 33);
    tenant_set(11, 0, 0, 0, 1, 2, 0);
    tenant_set(70, 0, 0, 0);
  endfunction

  // Ownership by context: tenant 8 shares tenant 0's and 1's indices
  function automatic void ownership_commands();
    sa_add(0, 3, 1'b1, 32'h1000);
    sa_add(8, 3, 1'b1, 32'h1001);
    sa_change(OP_SA_UPDATE, 8, 3);
    sa_change(OP_SA_DELETE, 8, 3);
    sa_add(8, 100, 1'b0, 32'h1002);
    sa_change(OP_SA_DELETE, 1, 100);
    sa_add(0, 3, 1'b0, 32'h1003);
    sa_add(1, 70, 1'b1, 32'h1000);
    sa_add(1, 71, 1'b1, 32'h1000);
    sa_add(1, 72, 1'b1, {FULL_SPI_MARK, 24'h1});
    sa_change(OP_SA_DELETE, 1, 70);
    sa_add(1, 72, 1'b1, 32'h1000);
    sa_add(2, 5000, 1'b0, 32'h1004);
    sa_change(OP_SA_UPDATE, 2, 200);
  endfunction

  // Key commands straight after an SA_ADD that fails at its lock, while that schedule still runs
  function automatic void add_after_failed_add();
    for (int t = 0; t < 8; t++) sa_add(t, t * 64, 1'b0, 32'h2000 + 32'(t));
    for (int n = 0; n < 48; n++) begin
      int failing = $urandom_range(7);
      int other = (failing + 1 + $urandom_range(6)) % 8;
      int sa = other * 64 + 1 + n;
      if ($urandom_range(1)) sa_add(failing, failing * 64, 1'b0, 32'h3000 + 32'(n), 64, 0, 1);
      else sa_add(failing, failing * 64 + 1 + n, 1'b0, 32'h3000 + 32'(n), 64, 3, 1);
      sa_add(other, sa, 1'($urandom_range(1)), 32'h4000 + 32'(n));
    end
  endfunction

  // ChaCha20-Poly1305 SAs beside AES ones: adds of both, refused suite bytes, updates that keep the
  // suite whatever their own suite byte says, and indices deleted and added with the other suite
  function automatic void chacha_commands();
    for (int t = 0; t < 4; t++) begin
      sa_add(t, t * 64 + 10, 1'b0, 32'h5000 + 32'(t), 64, t % 3, SUITE_CHACHA);
      sa_add(t, t * 64 + 11, 1'b1, 32'h5100 + 32'(t), 128, t % 3, SUITE_CHACHA);
      sa_add(t, t * 64 + 12, 1'(t % 2), 32'h5200 + 32'(t), 64, 0, t % 2);
    end

    // Refuse the ChaCha20 bit beside an AES code, and reserved bits with either suite
    for (int b = 1; b < 4; b++) begin
      sa_add(b, b * 64 + 20, 1'b1, 32'h5300 + 32'(b), 64, 0, SUITE_CHACHA, 8'(b));
    end
    for (int b = 5; b < 8; b++) begin
      sa_add(b % 4, (b % 4) * 64 + 21, 1'b1, 32'h5310 + 32'(b), 64, 0, SUITE_CHACHA, 8'(1 << b));
      sa_add(b % 4, (b % 4) * 64 + 22, 1'b1, 32'h5320 + 32'(b), 64, 0, b % 2, 8'(1 << b));
    end
    sa_add(0, 10, 1'b0, 32'h5400, 64, 0, SUITE_CHACHA, 8'h02);
    sa_add(1, 64 + 11, 1'b1, 32'h5401, 64, 0, 1, 8'h80);

    // Add the refused indices and SPIs properly, which finds nothing left behind
    for (int b = 1; b < 4; b++) begin
      sa_add(b, b * 64 + 20, 1'b1, 32'h5300 + 32'(b), 64, 0, SUITE_CHACHA);
    end
    sa_add(1, 64 + 21, 1'b1, 32'h5315, 64, 0, 0);

    // Update both suites with odd suite bytes, which the updates ignore
    odd_suite_percent = 100;
    for (int t = 0; t < 4; t++) begin
      sa_change(OP_SA_UPDATE, t, t * 64 + 10);
      sa_change(OP_SA_UPDATE, t, t * 64 + 12);
      sa_change(OP_SA_UPDATE, t, t * 64 + 11);
    end
    odd_suite_percent = 10;

    // Delete, then add the index again with the other suite
    for (int t = 0; t < 4; t++) begin
      sa_change(OP_SA_DELETE, t, t * 64 + 10);
      sa_add(t, t * 64 + 10, 1'b1, 32'h5500 + 32'(t), 64, 1, t % 2);
      sa_change(OP_SA_DELETE, t, t * 64 + 12);
      sa_add(t, t * 64 + 12, 1'b0, 32'h5600 + 32'(t), 64, 2, SUITE_CHACHA);
      sa_change(OP_SA_UPDATE, t, t * 64 + 10);
      sa_change(OP_SA_UPDATE, t, t * 64 + 12);
    end
    random_commands(100);
  endfunction

  // Each suite straight after an SA_ADD of the other suite that fails at its lock, so that an AES
  // schedule still runs while a ChaCha20 command goes through, then both suites back to back
  function automatic void chacha_after_failed_add();
    for (int t = 0; t < 8; t++) begin
      sa_add(t, t * 64, 1'b0, 32'h2000 + 32'(t), 64, 0, t % 2 ? int'(SUITE_CHACHA) : 1);
    end
    for (int n = 0; n < 48; n++) begin
      int   failing = $urandom_range(7);
      int   other = (failing + 1 + $urandom_range(6)) % 8;
      int   chacha_tenant = 2 * $urandom_range(3) + 1;
      int   sa = other * 64 + 1 + n;
      logic chacha_fails = n % 4 == 3;
      int   failing_suite = chacha_fails ? int'(SUITE_CHACHA) : 1;
      int   follow_suite = chacha_fails ? $urandom_range(1) : int'(SUITE_CHACHA);

      // Fail at the lock on a held index or on mode 3
      if ($urandom_range(1)) begin
        sa_add(failing, failing * 64, 1'b0, 32'h3000 + 32'(n), 64, 0, failing_suite);
      end else begin
        sa_add(failing, failing * 64 + 1 + n, 1'b0, 32'h3000 + 32'(n), 64, 3, failing_suite);
      end

      // Follow with the other suite, then add one of the first suite again
      if (!chacha_fails && $urandom_range(1)) begin
        sa_change(OP_SA_UPDATE, chacha_tenant, chacha_tenant * 64);
      end else begin
        sa_add(other, sa, 1'($urandom_range(1)), 32'h4000 + 32'(n), 64, 0, follow_suite);
      end
      sa_add(failing, failing * 64 + 1 + n, 1'($urandom_range(1)), 32'h4100 + 32'(n), 64, 0,
             chacha_fails ? int'(SUITE_CHACHA) : $urandom_range(1));
    end
  endfunction

  // AES-128 keys behind the fixed pattern, added and updated in both suites and directions, beside
  // AES-256 and ChaCha20-Poly1305 SAs whose keys take all 32 bytes
  function automatic void aes128_key_commands();
    for (int t = 0; t < 4; t++) begin
      sa_add(t, t * 64 + 30, 1'(t % 2), 32'h6000 + 32'(t), 64, t % 3, 0, 8'h00, 0);
      sa_add(t, t * 64 + 31, 1'(t / 2), 32'h6100 + 32'(t), 64, t % 3, 0, 8'h00, 1);
      sa_add(t, t * 64 + 32, 1'(t % 2), 32'h6200 + 32'(t), 64, 0, 1, 8'h00, 0);
      sa_add(t, t * 64 + 33, 1'(t / 2), 32'h6300 + 32'(t), 64, 0, SUITE_CHACHA);
    end

    // Update every SA twice, the second time with suite bytes that the updates ignore
    for (int pass = 0; pass < 2; pass++) begin
      odd_suite_percent = 100 * pass;
      for (int t = 0; t < 4; t++) begin
        for (int s = 30; s < 34; s++) sa_change(OP_SA_UPDATE, t, t * 64 + s);
      end
    end
    odd_suite_percent = 0;
  endfunction

  // Counter reads and flushes among SA commands, with traffic moving the lookup counts
  function automatic void stats_flush_commands();
    for (int t = 0; t < 4; t++) begin
      sa_add(t, t * 64 + 1, t % 2, 32'(300 + t));
      sa_add(t, t * 64 + 2, 1'b0, 32'(400 + t));
    end
    for (int n = 0; n < 80; n++) begin
      int tenant = $urandom_range(3);
      int choice = $urandom_range(9);
      int sa = tenant * 64 + $urandom_range(1, 3);
      if (choice < 3) stats_read(tenant, sa, 1'b0, DIR_OUT);
      else if (choice < 5) stats_read(tenant, sa, 1'b1, dir_e'($urandom_range(1)));
      else if (choice < 7) flush(tenant, sa);
      else if (choice == 7) sa_change(OP_SA_UPDATE, tenant, sa);
      else if (choice == 8)
        stats_read(tenant, $urandom_range(1) ? 16383 + $urandom_range(3) : 900, 1'b0, DIR_OUT);
      else flush($urandom_range(1) ? 64 + $urandom_range(100) : tenant, sa);
    end
  endfunction

  // SA_ADD and SA_DELETE pairs, so that deletes reach their write-back
  function automatic void add_delete_commands();
    for (int n = 0; n < 48; n++) begin
      int tenant = n % 4;
      int sa = tenant * 64 + 20 + n / 4;
      sa_add(tenant, sa, n % 2, 32'(600 + n));
      sa_change(OP_SA_DELETE, tenant, sa);
    end
  endfunction

  // Command driver: fill the ring ahead of the consumer, ring the doorbell in bursts
  task automatic drive_commands();
    int unsigned slots = 1 << cfg.cmd_size_log2;
    while (commands_written < commands.size()) begin
      int unsigned ahead = 32'((cmd_prod - cmd_cons) & ((2 * slots) - 1));
      int unsigned burst = $urandom_range(4, 1);
      for (int b = 0; b < burst && ahead < slots && commands_written < commands.size(); b++) begin
        logic [AXI_ADDR_W-1:0] address = CMD_BASE + CMD_RECORD_BYTES * (cmd_prod % slots);
        byte unsigned data[] = new[CMD_RECORD_BYTES];
        foreach (data[i]) data[i] = commands[commands_written].bytes[i];
        mem.poke_bytes(address, data);
        cmd_prod = RING_W'((cmd_prod + 1) % (2 * slots));
        commands_written++;
        ahead++;
      end
      repeat ($urandom_range(doorbell_gap)) @(posedge clk);
      if (!rst_n) return;
    end
  endtask

  // Completion consumer, sometimes slow so the ring fills
  task automatic consume_completions(int unsigned total);
    int unsigned slots = 1 << cfg.cpl_size_log2;
    while (completions_checked < total) begin
      @(posedge clk);
      if (!rst_n) return;
      if (cpl_prod != cpl_cons && $urandom_range(9) < 3) begin
        logic [AXI_ADDR_W-1:0] address = CPL_BASE + CPL_RECORD_BYTES * (cpl_cons % slots);
        command_t command = commands[completions_checked];
        byte unsigned got[CPL_RECORD_BYTES];
        for (int i = 0; i < CPL_RECORD_BYTES; i++) got[i] = mem.peek_byte(address + i);

        // A completion write with an error response leaves the entry as it was and still counts
        if (cpl_cons % slots == cpl_error_slot) begin
          foreach (got[i]) begin
            if (got[i] != CPL_MARK) begin
              fail($sformatf(
                   "completion %0d: entry in the failing slot was written", completions_checked));
              break;
            end
          end
          status_counts[command.status]++;
          cpl_failures++;
          completions_checked++;
          cpl_cons = RING_W'((cpl_cons + 1) % (2 * slots));
          continue;
        end

        // A failed fetch gives only the status and the valid byte
        if (command.fetch_failed) begin
          if (got[CPL_OFF_STATUS] != STATUS_MEM_ERROR || got[CPL_OFF_VALID] != 8'd1) begin
            fail($sformatf(
                 "completion %0d of a failed fetch: status %h valid %0d",
                 completions_checked,
                 got[CPL_OFF_STATUS],
                 got[CPL_OFF_VALID]
                 ));
          end
          status_counts[command.status]++;
          fetch_failures++;
          mem.poke_bytes(address, '{8'h00, 8'h00, 8'h00, 8'h00});
          completions_checked++;
          cpl_cons = RING_W'((cpl_cons + 1) % (2 * slots));
          continue;
        end

        if (got[CPL_OFF_OPCODE] != command.bytes[CMD_OFF_OPCODE] ||
            got[CPL_OFF_STATUS] != command.status || got[CPL_OFF_TENANT] != command.bytes[CMD_OFF_TENANT] ||
            got[CPL_OFF_VALID] != 8'd1) begin
          fail($sformatf(
               "completion %0d: opcode %h status %h tenant %0d valid %0d, expected %h %h %0d 1",
               completions_checked,
               got[CPL_OFF_OPCODE],
               got[CPL_OFF_STATUS],
               got[CPL_OFF_TENANT],
               got[CPL_OFF_VALID],
               command.bytes[CMD_OFF_OPCODE],
               command.status,
               command.bytes[CMD_OFF_TENANT]
               ));
        end
        for (int i = 0; i < 4; i++) begin
          if (got[CPL_OFF_COOKIE+i] != command.bytes[CMD_OFF_COOKIE+i]) begin
            fail($sformatf("completion %0d: cookie not echoed", completions_checked));
            break;
          end
        end
        for (int i = 0; i < 2; i++) begin
          if (got[CPL_OFF_SA+i] != command.bytes[CMD_OFF_SA+i]) fail("completion SA not echoed");
        end
        for (int i = CPL_OFF_COUNTERS; i < CPL_RECORD_BYTES; i++) begin
          if (got[i] != command.counters[8*(i-CPL_OFF_COUNTERS)+:8]) begin
            fail($sformatf(
                 "completion %0d: counter byte %0d is %h, expected %h",
                 completions_checked,
                 i,
                 got[i],
                 command.counters[8*(i-CPL_OFF_COUNTERS)+:8]
                 ));
            break;
          end
        end
        status_counts[command.status]++;
        mem.poke_bytes(address, '{8'h00, 8'h00, 8'h00, 8'h00});
        completions_checked++;
        cpl_cons = RING_W'((cpl_cons + 1) % (2 * slots));
      end
    end
  endtask

  // Cache command port model
  initial begin
    cache.req_ready    = 1'b0;
    cache.resp_valid   = 1'b0;
    cache.resp_blocked = 1'b0;
    forever begin
      @(posedge clk);
      cache.resp_valid <= 1'b0;
      cache.req_ready  <= rst_n && $urandom_range(3) != 0;
      if (!rst_n) begin
        model_valid.delete();
        model_ctx.delete();
        locked = 1'b0;
      end else if (cache.req_valid && cache.req_ready) begin
        automatic
        cache_call_t
        call = '{cache.req_op, cache.req_tenant, cache.req_sa, cache.req_ctx, 1'b0, 1'b0, '0};
        automatic cmd_status_e status = STATUS_OK;
        automatic crypto_ctx_t ctx = '0;
        seen_cache.push_back(call);
        case (call.op)
          CACHE_OP_LOCK: begin
            if (locked) fail("LOCK while a line is locked");
            locked = 1'b1;
            for (int d = 0; d < DIRS && deliver_waits; d++) begin
              if (16'(looked_up_count[call.tenant][d] + unlooked[call.tenant][d] -
                      deliver_admitted[d]) >= 16'h8000) begin
                fail($sformatf(
                     "LOCK before lookups of tenant %0d direction %0d caught up", call.tenant, d));
              end
            end
            if (!model_valid.exists(call.sa) || !model_valid[call.sa]) begin
              status = STATUS_NO_SA;
            end else begin
              ctx = model_ctx[call.sa];
              if (ctx.cfg.tenant != call.tenant) status = STATUS_OWNERSHIP;
            end
          end
          CACHE_OP_INSTALL, CACHE_OP_UPDATE: begin
            if (!locked) fail("context written without LOCK");
            model_valid[call.sa] = 1'b1;
            model_ctx[call.sa]   = call.ctx;
          end
          CACHE_OP_DELETE: begin
            if (!locked) fail("DELETE without LOCK");
            model_valid[call.sa] = 1'b0;
          end
          CACHE_OP_UNLOCK: begin
            if (!locked) fail("UNLOCK without LOCK");
            locked = 1'b0;
          end
          CACHE_OP_DRAIN: if (locked) fail("DRAIN before UNLOCK");
          CACHE_OP_FLUSH: begin
            if (locked) fail("FLUSH under a lock");
            if (!flush_valid || !flush_drained || flush_tenant != call.tenant) begin
              fail("cache FLUSH before the scheduler drained the tenant");
            end
            for (int d = 0; d < DIRS; d++) begin
              if (16'(looked_up_count[call.tenant][d] + unlooked[call.tenant][d] -
                      deliver_admitted[d]) >= 16'h8000) begin
                fail($sformatf("FLUSH before lookups of tenant %0d caught up", call.tenant));
              end
            end
            flushes_seen++;
          end
          default: fail("unexpected cache operation");
        endcase

        // An injected fault changes nothing beyond the status, as a failed fill or write-back
        if (seen_cache.size() <= expected_cache.size() &&
            expected_cache[seen_cache.size()-1].inject_error) begin
          status = STATUS_MEM_ERROR;
          ctx = '0;
          injected[call.op]++;
        end
        repeat ($urandom_range(cache_delay_max)) @(posedge clk);
        cache.resp_valid <= rst_n;
        cache.resp_status <= status;
        cache.resp_ctx <= ctx;
        cache.resp_blocked <= 1'b0;
        cache.resp_slot <= slot_of(call.sa);
        cache.req_ready <= 1'b0;
      end
    end
  end

  // Statistics port model: counters answer one to four cycles after the request
  initial begin
    stats.req_ready  = 1'b0;
    stats.resp_valid = 1'b0;
    forever begin
      @(posedge clk);
      stats.resp_valid <= 1'b0;
      stats.req_ready  <= rst_n && $urandom_range(2) != 0;
      if (rst_n && stats.req_valid && stats.req_ready) begin
        automatic stats_call_t call;
        call = '{
            stats.req_by_tenant,
            stats.req_by_tenant ? slot_t'(0) : stats.req_slot,
            stats.req_tenant,
            stats.req_dir
        };
        seen_stats.push_back(call);
        if (!call.by_tenant && !locked) fail("SA counters read without a locked line");
        stats.req_ready <= 1'b0;
        repeat ($urandom_range(3)) @(posedge clk);
        stats.resp_valid <= rst_n;
        stats.resp_counters <= counters_of(call);
      end
    end
  end

  // Scheduler flush model: drained some time after the request, and only while it is held
  int unsigned drain_wait;
  always @(posedge clk) begin
    if (!rst_n || !flush_valid) begin
      flush_drained <= 1'b0;
      drain_wait <= $urandom_range(300, 20);
    end else if (drain_wait != 0) begin
      drain_wait <= drain_wait - 1;
    end else begin
      flush_drained <= 1'b1;
    end
  end

  // SPI table model: a marked SPI finds no place
  initial begin
    spi.req_ready  = 1'b0;
    spi.resp_valid = 1'b0;
    forever begin
      @(posedge clk);
      spi.resp_valid <= 1'b0;
      spi.req_ready  <= rst_n && $urandom_range(3) != 0;
      if (!rst_n) begin
        model_spi.delete();
      end else if (spi.req_valid && spi.req_ready) begin
        automatic spi_call_t call = '{spi.req_delete, spi.req_tenant, spi.req_spi, spi.req_sa};
        automatic logic [TENANT_W+31:0] spi_key = {call.tenant, call.spi};
        automatic cmd_status_e status = STATUS_OK;
        seen_spi.push_back(call);
        if (!locked) fail("SPI change without a locked line");
        if (call.delete) begin
          if (!model_spi.exists(spi_key) || model_spi[spi_key] != call.sa) status = STATUS_NO_SA;
          else model_spi.delete(spi_key);
        end else if (model_spi.exists(spi_key)) begin
          status = STATUS_DUP_SPI;
        end else if (call.spi[31:24] == FULL_SPI_MARK) begin
          status = STATUS_TABLE_FULL;
        end else begin
          model_spi[spi_key] = call.sa;
        end
        repeat ($urandom_range(8)) @(posedge clk);
        spi.resp_valid  <= rst_n;
        spi.resp_status <= status;
        spi.req_ready   <= 1'b0;
      end
    end
  end

  // Command reads, completion writes and error pulses at the memory port
  always @(posedge clk) begin
    if (rst_n && arvalid && arready && arid[AXI_ID_W-1]) fetch_reads++;
    if (rst_n && awvalid && awready && awid == AXI_ID_W'(MEM_CLIENT_CMD)) cpl_writes++;
    if (rst_n && mem_error) mem_error_pulses++;
  end

  // Tenant broadcasts, and the admitted count when each command is taken
  always @(posedge clk) begin
    if (rst_n && tenant_cfg.valid) seen_tenant.push_back('{tenant_cfg.tenant, tenant_cfg.cfg});
    if (rst_n && dut.cmd_valid && dut.cmd_ready) begin
      deliver_admitted <= admitted_count[dut.cmd_record[8*CMD_OFF_TENANT+:TENANT_W]];
      deliver_waits <= dut.cmd_record[7:0] == OP_SA_UPDATE || dut.cmd_record[7:0] == OP_SA_DELETE ||
          dut.cmd_record[7:0] == OP_FLUSH;
    end
  end

  // A ChaCha20 command starts neither the key schedule nor the hash powers. A schedule that ends
  // while one runs was left by an earlier AES command, and is counted.
  int unsigned commands_taken;
  int unsigned stale_schedule_ends;
  always @(posedge clk) begin
    if (!rst_n) begin
      commands_taken <= 0;
    end else begin
      if (dut.cmd_valid && dut.cmd_ready) commands_taken <= commands_taken + 1;
      if (dut.exec_busy && commands_taken > 0 && commands_taken <= commands.size() &&
          commands[commands_taken-1].no_schedule) begin
        if (dut.expand_start || dut.hpow_start) begin
          fail($sformatf("command %0d starts a key schedule for ChaCha20", commands_taken - 1));
        end
        if (dut.expand_done) stale_schedule_ends++;
      end
    end
  end

  // Packet traffic: admissions jump ahead, lookups follow one every few cycles
  logic traffic_on;
  always @(posedge clk) begin
    flush_unlooked_valid <= 1'b0;
    if (!rst_n) begin
      for (int t = 0; t < TENANTS; t++) begin
        for (int d = 0; d < DIRS; d++) begin
          admitted_count[t][d]  <= 16'hfff0;
          looked_up_count[t][d] <= 16'hfff0;
          unlooked[t][d] = '0;
        end
      end
    end else if (traffic_on) begin
      int t = $urandom_range(7);
      int d = $urandom_range(1);
      if ($urandom_range(49) == 0) begin
        admitted_count[t][d] <= admitted_count[t][d] + 16'($urandom_range(60));

        // Admit packets to a flushed tenant with none waiting, so flushes meet pending packets
      end else if (flush_valid && looked_up_count[flush_tenant][d] + unlooked[flush_tenant][d] ==
                   admitted_count[flush_tenant][d] && $urandom_range(
              3
          ) == 0) begin
        admitted_count[flush_tenant][d] <= admitted_count[flush_tenant][d] +
            16'($urandom_range(8, 1));
      end
      for (int u = 0; u < 8; u++) begin
        for (int e = 0; e < DIRS; e++) begin
          if (looked_up_count[u][e] + unlooked[u][e] != admitted_count[u][e] && $urandom_range(
                  3
              ) == 0) begin
            // A flush drops some packets of its tenant from the pending list instead
            if (flush_valid && flush_tenant == u && $urandom_range(
                    2
                ) == 0 && !flush_unlooked_valid) begin
              flush_unlooked_valid <= 1'b1;
              flush_unlooked_tenant <= tenant_t'(u);
              flush_unlooked_dir <= dir_e'(e);
              unlooked[u][e] = unlooked[u][e] + 1'b1;
            end else begin
              looked_up_count[u][e] <= looked_up_count[u][e] + 1'b1;
            end
          end
        end
      end
    end
  end

  // Record key field that a written context gives: round key 0, and round key 1 for a 32-byte key
  function automatic logic [255:0] seen_record_key(crypto_ctx_t ctx);
    logic long_key = ctx.cfg.suite inside {SUITE_GCM256, SUITE_GMAC256, SUITE_CHACHA};
    return {ctx.round_keys[0], long_key ? ctx.round_keys[1] : 128'h0};
  endfunction

  function automatic void compare_calls();
    if (seen_cache.size() != expected_cache.size()) begin
      fail($sformatf("%0d cache requests, expected %0d", seen_cache.size(), expected_cache.size()));
    end
    for (int i = 0; i < seen_cache.size() && i < expected_cache.size(); i++) begin
      cache_call_t seen = seen_cache[i];
      cache_call_t want = expected_cache[i];
      if (seen.op != want.op || seen.tenant != want.tenant || seen.sa != want.sa) begin
        fail($sformatf(
             "cache request %0d: %s tenant %0d SA %0d, expected %s tenant %0d SA %0d",
             i,
             seen.op.name(),
             seen.tenant,
             seen.sa,
             want.op.name(),
             want.tenant,
             want.sa
             ));
        break;
      end
      if (want.check_ctx && seen_record_key(seen.ctx) != want.record_key) begin
        fail(
            $sformatf(
            "request %0d: record key %h, expected %h", i, seen_record_key(seen.ctx), want.record_key
            ));
      end
      if (want.check_ctx && seen.ctx != want.ctx) begin
        if (seen.ctx.round_keys[0] != want.ctx.round_keys[0]) begin
          fail($sformatf(
               "request %0d: round key 0 %h, expected %h",
               i,
               seen.ctx.round_keys[0],
               want.ctx.round_keys[0]
               ));
        end
        if (seen.ctx.round_keys != want.ctx.round_keys)
          fail($sformatf("request %0d: round keys differ", i));
        if (seen.ctx.h_powers != want.ctx.h_powers)
          fail($sformatf("request %0d: H powers differ", i));
        if (seen.ctx.cfg != want.ctx.cfg) fail($sformatf("request %0d: SA settings differ", i));
        if (seen.ctx.limits != want.ctx.limits) fail($sformatf("request %0d: limits differ", i));
      end
    end
    if (seen_spi.size() != expected_spi.size()) begin
      fail($sformatf("%0d SPI requests, expected %0d", seen_spi.size(), expected_spi.size()));
    end
    for (int i = 0; i < seen_spi.size() && i < expected_spi.size(); i++) begin
      if (seen_spi[i] != expected_spi[i]) begin
        fail($sformatf("SPI request %0d differs", i));
        break;
      end
    end
    if (seen_stats.size() != expected_stats.size()) begin
      fail($sformatf("%0d counter reads, expected %0d", seen_stats.size(), expected_stats.size()));
    end
    for (int i = 0; i < seen_stats.size() && i < expected_stats.size(); i++) begin
      if (seen_stats[i] != expected_stats[i]) fail($sformatf("counter read %0d differs", i));
    end
    if (seen_tenant.size() != expected_tenant.size()) begin
      fail($sformatf(
           "%0d tenant broadcasts, expected %0d", seen_tenant.size(), expected_tenant.size()));
    end
    for (int i = 0; i < seen_tenant.size() && i < expected_tenant.size(); i++) begin
      if (seen_tenant[i] != expected_tenant[i]) fail($sformatf("tenant broadcast %0d differs", i));
    end
  endfunction

  function automatic void clear_model();
    foreach (tenants[t]) tenants[t] = '{16'd0, 16'd0, 11'd0};
    min_total = 0;
    sa_valid.delete();
    sa_ctx.delete();
    spi_owner.delete();
    commands.delete();
    expected_cache.delete();
    expected_spi.delete();
    expected_tenant.delete();
    seen_cache.delete();
    seen_spi.delete();
    seen_tenant.delete();
    expected_stats.delete();
    seen_stats.delete();
    completions_checked = 0;
    commands_written = 0;
    fetch_reads = 0;
    cpl_writes = 0;
  endfunction

  // Registers as the driver programs them after reset
  task automatic program_registers(int unsigned epoch, int cmd_size, int cpl_size);
    cfg = '0;
    cfg.cmd_base = CMD_BASE;
    cfg.cmd_size_log2 = 5'(cmd_size);
    cfg.cpl_base = CPL_BASE;
    cfg.cpl_size_log2 = 5'(cpl_size);
    cfg.ctx_epoch = epoch;
    cfg.reserve_out = 11'(RESERVE_RESET);
    cfg.reserve_in = 11'(RESERVE_RESET);
    cmd_prod = '0;
    cpl_cons = '0;
  endtask

  task automatic run_all();
    fork
      drive_commands();
      consume_completions(commands.size());
    join
    repeat (50) @(posedge clk);
    compare_calls();
    if (cmd_cons != cmd_prod || busy) fail("commands left after the last completion");
    if (flush_valid) fail("flush request held after the last completion");

    // Every record is read and written once, an error response included
    if (fetch_reads != commands.size() || cpl_writes != commands.size()) begin
      fail($sformatf(
           "%0d fetches and %0d completion writes for %0d commands",
           fetch_reads,
           cpl_writes,
           commands.size()
           ));
    end
    $display("cycle %0d: %0d commands completed", cycle, completions_checked);
  endtask

  // Reset with commands in flight, then start over under a new epoch
  task automatic reset_in_traffic();
    fork
      begin
        fork
          drive_commands();
          consume_completions(commands.size());
        join
      end
      begin
        repeat ($urandom_range(20000, 3000)) @(posedge clk);
      end
    join_any
    disable fork;
    $display("cycle %0d: reset after %0d of %0d completions", cycle, completions_checked,
             commands.size());
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    clear_model();
    program_registers(32'h2, 3, 2);
    @(posedge clk);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == watchdog) begin
      fail("watchdog");
      $display("TEST FAILED: watchdog, %0d of %0d completions", completions_checked,
               commands.size());
      $fatal(1, "watchdog");
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "cmd_basic";
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2000000;
    mem_errors = test inside {"cmd_mem_errors", "cmd_chacha_mem_errors"};
    seed = $urandom_range(999999);
    load_keys(seed);
    fetch_error_slot = -1;
    cpl_error_slot = -1;
    lock_error_percent = 0;
    drain_error_percent = 0;
    flush_error_percent = 0;
    chacha_percent = 0;
    odd_suite_percent = 0;
    fixed_key_pad = test == "cmd_aes128_key";
    doorbell_gap = 60;
    cache_delay_max = 12;
    if (test.substr(0, 9) == "cmd_chacha") begin
      chacha_percent = 60;
      odd_suite_percent = 10;
    end

    // Run commands back to back on a fast memory, so that the schedule of a failing AES command
    // outlives it
    if (test == "cmd_chacha_after_fail") begin
      doorbell_gap = 2;
      cache_delay_max = 1;
      mem.read_latency_min = 20;
      mem.read_latency_max = 40;
      mem.write_latency_min = 5;
      mem.write_latency_max = 10;
    end
    if (mem_errors) begin
      injected[CACHE_OP_LOCK] = 0;
      injected[CACHE_OP_DRAIN] = 0;
      injected[CACHE_OP_FLUSH] = 0;
      fetch_error_slot = 5;
      cpl_error_slot = 2;
      lock_error_percent = 15;
      drain_error_percent = 50;
      flush_error_percent = 50;
      mem.add_error_window(CMD_BASE + CMD_RECORD_BYTES * fetch_error_slot,
                           CMD_BASE + CMD_RECORD_BYTES * (fetch_error_slot + 1));
      mem.add_error_window(CPL_BASE + CPL_RECORD_BYTES * cpl_error_slot,
                           CPL_BASE + CPL_RECORD_BYTES * (cpl_error_slot + 1));
      begin
        automatic byte unsigned mark[] = new[CPL_RECORD_BYTES];
        foreach (mark[i]) mark[i] = CPL_MARK;
        mem.poke_bytes(CPL_BASE + CPL_RECORD_BYTES * cpl_error_slot, mark);
      end
    end
    rst_n = 1'b0;
    engine_ready = 1'b0;
    traffic_on = 1'b0;
    clear_model();
    program_registers(32'h1, 3, 2);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    engine_ready <= 1'b1;
    traffic_on <= mem_errors ||
        test inside {"cmd_hitless", "cmd_stats_flush", "cmd_chacha", "cmd_chacha_mix"};

    if (test == "cmd_reset" || test == "cmd_chacha_reset") begin
      tenant_commands();
      random_commands(120);
      reset_in_traffic();
    end
    $display("cycle %0d: %s", cycle, test);
    tenant_commands();
    if (test == "cmd_ownership") ownership_commands();
    else if (test == "cmd_add_after_fail") add_after_failed_add();
    else if (test == "cmd_chacha") chacha_commands();
    else if (test == "cmd_chacha_after_fail") chacha_after_failed_add();
    else if (test == "cmd_stats_flush") stats_flush_commands();
    else if (test == "cmd_aes128_key") aes128_key_commands();
    else random_commands(test == "cmd_hitless" ? 60 : 150);
    if (mem_errors) begin
      stats_flush_commands();
      add_delete_commands();
    end
    run_all();
    foreach (status_counts[s]) $display("status %0d: %0d completions", s, status_counts[s]);
    if (test == "cmd_stats_flush") begin
      int unsigned dropped = 0;
      for (int t = 0; t < 8; t++) dropped += unlooked[t][0] + unlooked[t][1];
      $display("%0d counter reads, %0d flushes, %0d pending drops", seen_stats.size(),
               flushes_seen, dropped);
      if (seen_stats.size() < 10 || flushes_seen < 5 || dropped == 0)
        fail("too few reads or flushes");
    end
    if (test.substr(0, 9) == "cmd_chacha") begin
      int unsigned chacha_installs;
      chacha_installs = 0;
      foreach (seen_cache[i]) begin
        if (seen_cache[i].op inside {CACHE_OP_INSTALL, CACHE_OP_UPDATE} &&
            seen_cache[i].ctx.cfg.suite == SUITE_CHACHA) begin
          chacha_installs++;
        end
      end
      $display("%0d ChaCha20 contexts written, %0d AES schedules ended inside ChaCha20 commands",
               chacha_installs, stale_schedule_ends);
      if (chacha_installs < 10) fail("too few ChaCha20 contexts written");
      if (test == "cmd_chacha_after_fail" && stale_schedule_ends == 0) begin
        fail("no AES schedule was still running during a ChaCha20 command");
      end
    end
    if (test == "cmd_aes128_key") begin
      automatic suite_e key_suites[4] = '{SUITE_GCM128, SUITE_GMAC128, SUITE_GCM256, SUITE_CHACHA};
      int unsigned installs[suite_e];
      int unsigned updates[suite_e];
      foreach (key_suites[i]) begin
        installs[key_suites[i]] = 0;
        updates[key_suites[i]]  = 0;
      end
      foreach (seen_cache[i]) begin
        if (seen_cache[i].op == CACHE_OP_INSTALL) installs[seen_cache[i].ctx.cfg.suite]++;
        if (seen_cache[i].op == CACHE_OP_UPDATE) updates[seen_cache[i].ctx.cfg.suite]++;
      end

      // Four SAs of each suite, each updated twice
      foreach (key_suites[i]) begin
        $display("%s: %0d contexts added, %0d updated", key_suites[i].name(),
                 installs[key_suites[i]], updates[key_suites[i]]);
        if (installs[key_suites[i]] != 4 || updates[key_suites[i]] != 8) begin
          fail($sformatf("%s: not every add and update wrote its context", key_suites[i].name()));
        end
      end
    end
    if (mem_errors) begin
      $display("%0d failed fetches, %0d failed completion writes", fetch_failures, cpl_failures);
      $display("%0d LOCK, %0d DRAIN and %0d FLUSH errors, %0d error pulses",
               injected[CACHE_OP_LOCK], injected[CACHE_OP_DRAIN], injected[CACHE_OP_FLUSH],
               mem_error_pulses);
      if (fetch_failures < 5 || cpl_failures < 5 || injected[CACHE_OP_LOCK] < 3 ||
          injected[CACHE_OP_DRAIN] < 2 || injected[CACHE_OP_FLUSH] < 1) begin
        fail("too few memory errors of some kind");
      end
      if (mem_error_pulses == 0) fail("no error pulse from the memory port");
    end else if (mem_error_pulses != 0) begin
      fail("error pulse without an error response");
    end
    if (errors == 0) begin
      $display("TEST PASSED: %s, %0d commands", test, completions_checked);
      $finish;
    end else begin
      $display("TEST FAILED: %s, %0d errors", test, errors);
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
