// Command decode and execution

module mcx_cmd_exec
  import mcx_pkg::*;
#(
    localparam int unsigned RecordWidth = 8 * CMD_RECORD_BYTES,
    localparam int unsigned CountWidth  = 16
) (
    input logic clk,
    input logic rst_n,

    // Settings
    input logic [            31:0] ctx_epoch,
    input logic [PAGE_COUNT_W-1:0] reserve_out,
    input logic [PAGE_COUNT_W-1:0] reserve_in,

    // Fetched commands
    input  logic                   cmd_valid,
    output logic                   cmd_ready,
    input  logic [RecordWidth-1:0] cmd_record,
    input  logic                   cmd_error,

    // Completions
    input  logic                   cpl_room,
    output logic                   cpl_valid,
    input  logic                   cpl_ready,
    output logic [RecordWidth-1:0] cpl_record,

    // Unit ports
    mcx_cache_cmd_if.client  cache,
    mcx_spi_cmd_if.client    spi,
    mcx_tenant_cfg_if.source tenant_cfg,
    mcx_stats_rd_if.client   stats,

    // Tenant flush in the scheduler
    output logic    flush_valid,
    output tenant_t flush_tenant,
    input  logic    flush_drained,
    input  logic    flush_unlooked_valid,
    input  tenant_t flush_unlooked_tenant,
    input  dir_e    flush_unlooked_dir,

    // Packets admitted and looked up, per tenant and direction
    input logic [TENANTS-1:0][DIRS-1:0][CountWidth-1:0] admitted_count,
    input logic [TENANTS-1:0][DIRS-1:0][CountWidth-1:0] looked_up_count,

    // Key schedule and hash powers
    output logic                             expand_start,
    output logic                             expand_aes256,
    output logic [             255:0]        key,
    input  logic                             expand_busy,
    input  logic                             expand_done,
    input  logic [AES_ROUND_KEYS-1:0][127:0] round_keys,
    output logic                             hpow_start,
    input  logic                             hpow_busy,
    input  logic                             hpow_done,
    input  logic [      H_POWERS-1:0][127:0] h_powers,

    output logic busy
);

  localparam int unsigned BufferPages = PAGES;
  localparam int unsigned SpiMin = 256;
  localparam int unsigned MshrCapMax = MSHRS;
  localparam int unsigned TotalWidth = PAGE_COUNT_W + TENANT_W + 1;
  localparam int unsigned CounterWidth = COUNTERS * 64;

  typedef enum logic [4:0] {
    EXEC_IDLE,
    EXEC_DECODE,
    EXEC_TENANT_CHECK,
    EXEC_TENANT_WRITE,
    EXEC_WAIT_LOOKUP,
    EXEC_CACHE_REQ,
    EXEC_CACHE_WAIT,
    EXEC_KEYS,
    EXEC_HPOW,
    EXEC_CHACHA_KEY,
    EXEC_SPI_REQ,
    EXEC_SPI_WAIT,
    EXEC_STATS_REQ,
    EXEC_STATS_WAIT,
    EXEC_FLUSH_STOP,
    EXEC_FLUSH_LOOKUP,
    EXEC_FLUSH_DRAIN,
    EXEC_COMPLETE
  } exec_state_e;

  exec_state_e state;
  logic [RecordWidth-1:0] cmd;
  logic fetch_error;
  cmd_status_e status;
  cache_op_e cache_op;
  crypto_ctx_t ctx;

  // Command fields
  opcode_e opcode;
  logic [7:0] flags;
  logic [7:0] tenant_byte;
  logic [7:0] suite_mode;
  logic [15:0] sa_field;
  logic [15:0] window_field;
  spi_t spi_field;
  tenant_t tenant;
  sa_t sa;
  dir_e cmd_dir;
  logic tenant_bad;
  logic sa_bad;
  logic fields_bad;
  logic suite_bad;
  logic add_chacha;
  logic ctx_chacha;
  logic is_sa_command;
  logic in_range;

  // TENANT_SET fields
  logic [7:0] weight;
  logic [7:0] default_field;
  logic [7:0] mshr_cap_field;
  logic [15:0] range_base;
  logic [15:0] range_count;
  tenant_cfg_t new_cfg;
  logic tenant_fields_bad;
  logic [TotalWidth-1:0] buf_total;
  logic [TotalWidth-1:0] buf_others;

  // Tenant table
  tenant_t read_tenant;
  sa_t table_base;
  logic [SA_W:0] table_count;
  logic [PAGE_COUNT_W-1:0] table_min;
  logic [PAGE_COUNT_W+TENANT_W-1:0] table_total;
  logic table_write;

  // Lookup drain
  logic [DIRS-1:0][CountWidth-1:0] snapshot;
  logic [DIRS-1:0][CountWidth-1:0] looked_up;
  logic [DIRS-1:0][CountWidth-1:0] behind;
  logic [TENANTS-1:0][DIRS-1:0][CountWidth-1:0] unlooked;
  logic lookups_done;

  // Statistics snapshot
  logic by_tenant;
  slot_t stats_slot;
  logic [CounterWidth-1:0] counters;

  // Key material
  logic [255:0] key_field;
  logic keys_ready;
  logic keys_taken;
  logic [AES_ROUND_KEYS-1:0][127:0] chacha_round_keys;

  function automatic logic [7:0] field8(input logic [RecordWidth-1:0] record, input int offset);
    return record[8*offset+:8];
  endfunction

  // Integers are little-endian in host records
  function automatic logic [15:0] field16(input logic [RecordWidth-1:0] record, input int offset);
    return record[8*offset+:16];
  endfunction

  function automatic logic [31:0] field32(input logic [RecordWidth-1:0] record, input int offset);
    return record[8*offset+:32];
  endfunction

  function automatic logic [63:0] field64(input logic [RecordWidth-1:0] record, input int offset);
    return record[8*offset+:64];
  endfunction

  // Keys, salts and addresses are byte strings, byte 0 most significant
  function automatic logic [31:0] string32(input logic [RecordWidth-1:0] record, input int offset);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[31-8*i-:8] = record[8*(offset+i)+:8];
    return value;
  endfunction

  function automatic logic [127:0] string128(input logic [RecordWidth-1:0] record,
                                             input int offset);
    logic [127:0] value;
    for (int i = 0; i < 16; i++) value[127-8*i-:8] = record[8*(offset+i)+:8];
    return value;
  endfunction

  // Decode
  assign opcode = opcode_e'(field8(cmd, CMD_OFF_OPCODE));
  assign flags = field8(cmd, CMD_OFF_FLAGS);
  assign tenant_byte = field8(cmd, CMD_OFF_TENANT);
  assign suite_mode = field8(cmd, CMD_OFF_SUITE_MODE);
  assign sa_field = field16(cmd, CMD_OFF_SA);
  assign window_field = field16(cmd, CMD_OFF_WINDOW);
  assign spi_field = field32(cmd, CMD_OFF_SPI);
  assign tenant = tenant_byte[TENANT_W-1:0];
  assign sa = sa_field[SA_W-1:0];
  assign cmd_dir = dir_e'(flags[CMD_FLAG_DIR_IN]);
  assign by_tenant = flags[CMD_FLAG_BY_TENANT];
  assign key_field = {string128(cmd, CMD_OFF_KEY), string128(cmd, CMD_OFF_KEY + 16)};

  // Move an AES-128 key from bytes 16 to 31 of the field to the top of the schedule's key
  assign key = expand_aes256 ? key_field : {key_field[127:0], 128'h0};

  assign tenant_bad = tenant_byte >= 8'(TENANTS);
  assign sa_bad = sa_field >= 16'(SA_COUNT);
  assign is_sa_command = opcode == OP_SA_ADD || opcode == OP_SA_UPDATE || opcode == OP_SA_DELETE ||
      (opcode == OP_STATS_READ && !flags[CMD_FLAG_BY_TENANT]);
  assign in_range = sa >= table_base && {1'b0, sa} < {1'b0, table_base} + table_count;
  assign suite_bad = suite_mode[7:SUITE_MODE_CHACHA_BIT+1] != '0 ||
      (suite_mode[SUITE_MODE_CHACHA_BIT] && suite_mode[SUITE_MODE_SUITE_LSB+:2] != '0);
  assign fields_bad = spi_field < 32'(SpiMin) || suite_bad ||
      suite_mode[SUITE_MODE_MODE_LSB+:2] > 2'(MODE_TRANSPORT) ||
      (cmd_dir == DIR_IN &&
       (window_field < 16'(WINDOW_MIN) || window_field > 16'(WINDOW_MAX)));

  // A ChaCha20 key is stored as it is, in the first two round keys
  assign add_chacha = suite_mode[SUITE_MODE_CHACHA_BIT];
  assign ctx_chacha = ctx.cfg.suite == SUITE_CHACHA;

  always_comb begin
    chacha_round_keys = '0;
    chacha_round_keys[0] = key_field[255:128];
    chacha_round_keys[1] = key_field[127:0];
  end

  // TENANT_SET fields
  assign weight = field8(cmd, TCMD_OFF_WEIGHT);
  assign default_field = field8(cmd, TCMD_OFF_DEFAULT);
  assign mshr_cap_field = field8(cmd, TCMD_OFF_MSHR_CAP);
  assign range_base = field16(cmd, TCMD_OFF_SA_BASE);
  assign range_count = field16(cmd, TCMD_OFF_SA_COUNT);
  assign tenant_fields_bad = weight == '0 || default_field > 8'(DEFAULT_EXCEPTION) ||
      mshr_cap_field == '0 ||
      mshr_cap_field > 8'(MshrCapMax) ||
      17'(range_base) + 17'(range_count) > 17'(SA_COUNT);

  always_comb begin
    new_cfg = '0;
    new_cfg.weight = weight;
    new_cfg.rate = field32(cmd, TCMD_OFF_RATE) [15:0];
    new_cfg.rate_enable = field8(cmd, TCMD_OFF_RATE_ENABLE) [0];
    new_cfg.burst = field32(cmd, TCMD_OFF_BURST) [23:0];
    new_cfg.buf_min_pages = field32(cmd, TCMD_OFF_BUF_MIN) [PAGE_COUNT_W-1:0];
    new_cfg.buf_min_split = field32(cmd, TCMD_OFF_BUF_MIN) [TCMD_BUF_MIN_SPLIT_BIT];
    new_cfg.buf_quota_pages = field32(cmd, TCMD_OFF_BUF_QUOTA) [PAGE_COUNT_W-1:0];
    new_cfg.default_action = default_e'(default_field[1:0]);
    new_cfg.sa_base = range_base[SA_W-1:0];
    new_cfg.sa_count = range_count[SA_W:0];
    new_cfg.mshr_cap = mshr_cap_field[MSHR_W:0];
    new_cfg.occupancy_cap = field16(cmd, TCMD_OFF_OCCUPANCY_CAP) [10:0];
  end

  mcx_cmd_tenants u_tenants (
      .clk           (clk),
      .rst_n         (rst_n),
      .read_tenant   (read_tenant),
      .sa_base       (table_base),
      .sa_count      (table_count),
      .buf_min       (table_min),
      .buf_min_total (table_total),
      .write_valid   (table_write),
      .write_tenant  (tenant),
      .write_sa_base (new_cfg.sa_base),
      .write_sa_count(new_cfg.sa_count),
      .write_buf_min (new_cfg.buf_min_pages)
  );

  // Read the entry while the command is taken, so it is there at decode
  assign read_tenant = state == EXEC_IDLE ? cmd_record[8*CMD_OFF_TENANT+:TENANT_W] : tenant;
  assign table_write = state == EXEC_TENANT_WRITE;
  assign buf_total   = buf_others + TotalWidth'(new_cfg.buf_min_pages);

  // Lookup drain: both directions, compared modulo the counter width
  always_comb begin
    lookups_done = 1'b1;
    for (int d = 0; d < DIRS; d++) begin
      behind[d] = looked_up[d] - snapshot[d];
      if (behind[d][CountWidth-1]) lookups_done = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int d = 0; d < DIRS; d++) begin
      looked_up[d] <= looked_up_count[tenant][d] + unlooked[tenant][d];
    end
    if (state == EXEC_DECODE || state == EXEC_FLUSH_STOP) begin
      snapshot <= admitted_count[tenant];
    end
  end

  // A packet that a flush drops from the pending list was admitted but is never looked up. Count
  // it for good, or every later drain of its tenant would wait for it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unlooked <= '0;
    end else if (flush_unlooked_valid) begin
      unlooked[flush_unlooked_tenant][flush_unlooked_dir] <=
          unlooked[flush_unlooked_tenant][flush_unlooked_dir] + 1'b1;
    end
  end

  // A ChaCha20 command never starts the schedule and never takes its keys, so a schedule left
  // running by an AES command that failed at its lock cannot reach a ChaCha20 context
  assign keys_taken = (state == EXEC_HPOW && hpow_done) || state == EXEC_CHACHA_KEY;

  // A start of the key schedule clears keys_ready one cycle late, so it blocks the hash start too
  assign hpow_start = state == EXEC_KEYS && keys_ready && !expand_start && !expand_busy &&
      !hpow_busy;

  // Unit requests
  assign cmd_ready = rst_n && state == EXEC_IDLE && cpl_room;
  assign cache.req_valid = state == EXEC_CACHE_REQ;
  assign cache.req_op = cache_op;
  assign cache.req_tenant = tenant;
  assign cache.req_sa = sa;
  assign cache.req_ctx = ctx;
  assign cache.req_refuse_blocked = opcode == OP_SA_UPDATE || opcode == OP_STATS_READ;
  assign spi.req_valid = state == EXEC_SPI_REQ;
  assign spi.req_delete = opcode == OP_SA_DELETE;
  assign spi.req_tenant = tenant;
  assign spi.req_spi = ctx.cfg.spi;
  assign spi.req_sa = sa;
  assign stats.req_valid = state == EXEC_STATS_REQ;
  assign stats.req_by_tenant = by_tenant;
  assign stats.req_slot = stats_slot;
  assign stats.req_tenant = tenant;
  assign stats.req_dir = cmd_dir;
  assign flush_tenant = tenant;
  assign cpl_valid = state == EXEC_COMPLETE;
  assign busy = state != EXEC_IDLE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= EXEC_IDLE;
      status <= STATUS_OK;
      cache_op <= CACHE_OP_LOCK;
      expand_start <= 1'b0;
      keys_ready <= 1'b0;
      tenant_cfg.valid <= 1'b0;
      flush_valid <= 1'b0;
    end else begin
      expand_start <= 1'b0;
      tenant_cfg.valid <= 1'b0;
      if (expand_start) begin
        keys_ready <= 1'b0;
      end else if (expand_done) begin
        keys_ready <= 1'b1;
      end

      case (state)
        EXEC_IDLE: begin
          if (cmd_valid && cmd_ready) begin
            status <= STATUS_OK;
            cache_op <= CACHE_OP_LOCK;
            state <= EXEC_DECODE;
          end
        end

        // Ownership first, then fields
        EXEC_DECODE: begin
          state <= EXEC_COMPLETE;
          if (fetch_error) begin
            status <= STATUS_MEM_ERROR;
          end else if (opcode == OP_NOP) begin
            status <= STATUS_OK;
          end else if (opcode == OP_TENANT_SET) begin
            if (tenant_bad || tenant_fields_bad) begin
              status <= STATUS_BAD_FIELD;
            end else begin
              state <= EXEC_TENANT_CHECK;
            end
          end else if (opcode == OP_FLUSH) begin
            if (tenant_bad) begin
              status <= STATUS_BAD_FIELD;
            end else begin
              flush_valid <= 1'b1;
              state <= EXEC_FLUSH_STOP;
            end
          end else if (opcode == OP_STATS_READ && by_tenant) begin
            if (tenant_bad) begin
              status <= STATUS_BAD_FIELD;
            end else begin
              state <= EXEC_STATS_REQ;
            end
          end else if (!is_sa_command) begin
            status <= STATUS_BAD_OPCODE;
          end else if (tenant_bad || sa_bad) begin
            status <= STATUS_BAD_FIELD;
          end else if (!in_range) begin
            status <= STATUS_OWNERSHIP;
          end else if (opcode == OP_STATS_READ) begin
            state <= EXEC_CACHE_REQ;
          end else if (opcode == OP_SA_ADD) begin
            expand_start <= !add_chacha;
            expand_aes256 <= suite_mode[SUITE_MODE_SUITE_LSB];
            state <= EXEC_CACHE_REQ;
          end else begin
            state <= EXEC_WAIT_LOOKUP;
          end
        end

        EXEC_TENANT_CHECK: begin
          if (buf_total > TotalWidth'(BufferPages)) begin
            status <= STATUS_BAD_CONFIG;
            state  <= EXEC_COMPLETE;
          end else begin
            state <= EXEC_TENANT_WRITE;
          end
        end

        EXEC_TENANT_WRITE: begin
          tenant_cfg.valid <= 1'b1;
          state <= EXEC_COMPLETE;
        end

        // Every packet admitted before the command has passed lookup
        EXEC_WAIT_LOOKUP: begin
          if (lookups_done) begin
            state <= EXEC_CACHE_REQ;
          end
        end

        EXEC_CACHE_REQ: begin
          if (cache.req_ready) begin
            state <= EXEC_CACHE_WAIT;
          end
        end

        EXEC_CACHE_WAIT: begin
          if (cache.resp_valid) begin
            case (cache_op)
              CACHE_OP_LOCK: begin
                cache_op <= CACHE_OP_UNLOCK;
                state <= EXEC_CACHE_REQ;
                if (cache.resp_status == STATUS_OWNERSHIP || cache.resp_status == STATUS_MEM_ERROR) begin
                  status <= cache.resp_status;
                end else if (cache.resp_blocked &&
                             (opcode == OP_SA_UPDATE || opcode == OP_STATS_READ)) begin
                  status <= STATUS_MEM_ERROR;
                end else if (opcode == OP_SA_ADD) begin
                  if (fields_bad) begin
                    status <= STATUS_BAD_FIELD;
                  end else if (cache.resp_status == STATUS_OK) begin
                    status <= STATUS_BAD_CONFIG;
                  end else begin
                    state <= ctx_chacha ? EXEC_CHACHA_KEY : EXEC_KEYS;
                  end
                end else if (cache.resp_status != STATUS_OK) begin
                  status <= cache.resp_status;
                end else if (opcode == OP_STATS_READ) begin
                  state <= EXEC_STATS_REQ;
                end else if (opcode == OP_SA_UPDATE &&
                             cache.resp_ctx.cfg.suite == SUITE_CHACHA) begin
                  state <= EXEC_CHACHA_KEY;
                end else if (opcode == OP_SA_UPDATE) begin
                  expand_start <= 1'b1;
                  expand_aes256 <= cache.resp_ctx.cfg.suite[0];
                  state <= EXEC_KEYS;
                end else if (cache.resp_ctx.cfg.dir == DIR_IN) begin
                  state <= EXEC_SPI_REQ;
                end else begin
                  cache_op <= CACHE_OP_DELETE;
                end
              end
              CACHE_OP_UNLOCK: begin
                if (status == STATUS_OK && opcode != OP_SA_ADD && opcode != OP_STATS_READ) begin
                  cache_op <= CACHE_OP_DRAIN;
                  state <= EXEC_CACHE_REQ;
                end else begin
                  state <= EXEC_COMPLETE;
                end
              end

              // The delete has taken effect, so a failed write-back only changes the status
              CACHE_OP_DRAIN: begin
                if (cache.resp_status == STATUS_MEM_ERROR) begin
                  status <= STATUS_MEM_ERROR;
                end
                state <= EXEC_COMPLETE;
              end

              // Lines written back and invalidated, so admission resumes
              CACHE_OP_FLUSH: begin
                if (cache.resp_status != STATUS_OK) begin
                  status <= cache.resp_status;
                end
                flush_valid <= 1'b0;
                state <= EXEC_COMPLETE;
              end

              default: begin
                if (cache.resp_status != STATUS_OK) begin
                  status <= cache.resp_status;
                end
                cache_op <= CACHE_OP_UNLOCK;
                state <= EXEC_CACHE_REQ;
              end
            endcase
          end
        end

        EXEC_KEYS: begin
          if (hpow_start) begin
            state <= EXEC_HPOW;
          end
        end

        EXEC_HPOW, EXEC_CHACHA_KEY: begin
          if (keys_taken) begin
            cache_op <= opcode == OP_SA_ADD ? CACHE_OP_INSTALL : CACHE_OP_UPDATE;
            state <= opcode == OP_SA_ADD && cmd_dir == DIR_IN ? EXEC_SPI_REQ : EXEC_CACHE_REQ;
          end
        end

        // A refused SPI change fails the command with nothing else changed
        EXEC_SPI_REQ: begin
          if (spi.req_ready) begin
            state <= EXEC_SPI_WAIT;
          end
        end

        EXEC_SPI_WAIT: begin
          if (spi.resp_valid) begin
            state <= EXEC_CACHE_REQ;
            if (spi.resp_status != STATUS_OK) begin
              status   <= spi.resp_status;
              cache_op <= CACHE_OP_UNLOCK;
            end else begin
              cache_op <= opcode == OP_SA_ADD ? CACHE_OP_INSTALL : CACHE_OP_DELETE;
            end
          end
        end

        // Counters of a tenant, or of the SA whose line is locked
        EXEC_STATS_REQ: begin
          if (stats.req_ready) begin
            state <= EXEC_STATS_WAIT;
          end
        end

        EXEC_STATS_WAIT: begin
          if (stats.resp_valid) begin
            state <= by_tenant ? EXEC_COMPLETE : EXEC_CACHE_REQ;
          end
        end

        // Snapshot again once admission has stopped for the tenant
        EXEC_FLUSH_STOP: state <= EXEC_FLUSH_LOOKUP;

        EXEC_FLUSH_LOOKUP: begin
          if (lookups_done) begin
            state <= EXEC_FLUSH_DRAIN;
          end
        end

        // Queued and parked packets dropped, and every dispatched one committed
        EXEC_FLUSH_DRAIN: begin
          if (flush_drained) begin
            cache_op <= CACHE_OP_FLUSH;
            state <= EXEC_CACHE_REQ;
          end
        end

        EXEC_COMPLETE: begin
          if (cpl_ready) begin
            state <= EXEC_IDLE;
          end
        end

        default: state <= EXEC_IDLE;
      endcase
    end
  end

  // Command, context and tenant settings
  always_ff @(posedge clk) begin
    if (state == EXEC_IDLE && cmd_valid && cmd_ready) begin
      cmd <= cmd_record;
      fetch_error <= cmd_error;
      counters <= '0;
    end
    if (state == EXEC_CACHE_WAIT && cache.resp_valid && cache_op == CACHE_OP_LOCK) begin
      stats_slot <= cache.resp_slot;
    end
    if (state == EXEC_STATS_WAIT && stats.resp_valid) begin
      counters <= stats.resp_counters;
    end
    if (state == EXEC_DECODE) begin
      buf_others <= TotalWidth'(table_total) - TotalWidth'(table_min) + TotalWidth'(reserve_out) +
          TotalWidth'(reserve_in);
      ctx <= '0;
      ctx.cfg.valid <= 1'b1;
      ctx.cfg.tenant <= tenant;
      ctx.cfg.dir <= cmd_dir;
      ctx.cfg.suite <= suite_mode_suite(suite_mode);
      ctx.cfg.mode <= mode_e'(suite_mode[SUITE_MODE_MODE_LSB+:2]);
      ctx.cfg.natt <= flags[CMD_FLAG_NATT];
      ctx.cfg.esn <= flags[CMD_FLAG_ESN];
      ctx.cfg.window <= window_field[WINDOW_SIZE_W-1:0];
      ctx.cfg.spi <= spi_field;
    end
    if (state == EXEC_CACHE_WAIT && cache.resp_valid && cache_op == CACHE_OP_LOCK &&
        opcode != OP_SA_ADD) begin
      ctx <= cache.resp_ctx;
    end

    // New keys and the fields that an update replaces
    if (keys_taken) begin
      ctx.cfg.epoch <= opcode == OP_SA_ADD ? ctx_epoch : ctx.cfg.epoch;
      ctx.cfg.salt <= string32(cmd, CMD_OFF_SALT);
      ctx.cfg.udp_src_port <= field16(cmd, CMD_OFF_UDP_SRC);
      ctx.cfg.udp_dst_port <= field16(cmd, CMD_OFF_UDP_DST);
      ctx.cfg.ttl <= field8(cmd, CMD_OFF_TTL);
      ctx.cfg.dscp <= field8(cmd, CMD_OFF_DSCP) [5:0];
      ctx.cfg.tunnel_src <= string128(cmd, CMD_OFF_TUNNEL_SRC);
      ctx.cfg.tunnel_dst <= string128(cmd, CMD_OFF_TUNNEL_DST);
      ctx.round_keys <= ctx_chacha ? chacha_round_keys : round_keys;
      ctx.h_powers <= ctx_chacha ? '0 : h_powers;
      ctx.limits.bytes_soft <= field64(cmd, CMD_OFF_LIFE_BYTES_SOFT);
      ctx.limits.bytes_hard <= field64(cmd, CMD_OFF_LIFE_BYTES_HARD);
      ctx.limits.packets_soft <= field64(cmd, CMD_OFF_LIFE_PKTS_SOFT);
      ctx.limits.packets_hard <= field64(cmd, CMD_OFF_LIFE_PKTS_HARD);
    end
    if (state == EXEC_TENANT_WRITE) begin
      tenant_cfg.tenant <= tenant;
      tenant_cfg.cfg <= new_cfg;
    end
  end

  // Completion record
  always_comb begin
    cpl_record = '0;
    cpl_record[8*CPL_OFF_OPCODE+:8] = field8(cmd, CMD_OFF_OPCODE);
    cpl_record[8*CPL_OFF_STATUS+:8] = status;
    cpl_record[8*CPL_OFF_TENANT+:8] = tenant_byte;
    cpl_record[8*CPL_OFF_VALID+:8] = 8'd1;
    cpl_record[8*CPL_OFF_COOKIE+:32] = field32(cmd, CMD_OFF_COOKIE);
    cpl_record[8*CPL_OFF_SA+:16] = sa_field;
    cpl_record[8*CPL_OFF_COUNTERS+:CounterWidth] = counters;
  end

endmodule
