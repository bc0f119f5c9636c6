// Context cache definitions

package mcx_cache_pkg;

  import mcx_pkg::*;

  localparam int unsigned RECORD_W = CTX_RECORD_BYTES * 8;
  localparam int unsigned STATS_W = COUNTERS * 64;
  localparam int unsigned LOOKED_UP_W = 16;
  localparam int unsigned LRU_W = CACHE_WAY_W;
  localparam int unsigned IDLE_W = 4;
  localparam int unsigned PEND_W = PAGE_W + 1;
  localparam int unsigned LIST_COUNT_W = PAGE_W + 1;
  localparam int unsigned OCC_W = 11;
  localparam int unsigned WB_DEPTH = 64;
  localparam int unsigned WB_W = 6;

  // Flags bit of an expiry on a lease error
  localparam int unsigned CTX_FLAG_LEASE_EXPIRED = 6;

  // Blocked SA bits are kept 64 to a row, so the store is 256 x 64
  localparam int unsigned BLOCKED_ROW_BITS = 64;

  // Write-back entries that a new miss leaves to retries, commands and overflow releases
  localparam int unsigned WB_RESERVE = 4;

  // Write-backs of a flush or a delete drain in flight at once
  localparam int unsigned WB_COMMAND_MAX = 8;

  // Idle ticks come every COLD_TIME/8 cycles, so a line is cold after between 1 and 9/8 COLD_TIME
  localparam logic [IDLE_W-1:0] COLD_IDLE = IDLE_W'(9);

  typedef logic [RECORD_W-1:0] record_t;
  typedef logic [STATS_W-1:0] stats_t;
  typedef logic [CACHE_SET_W-1:0] set_t;
  typedef logic [CACHE_WAY_W-1:0] way_t;
  typedef logic [CACHE_WAY_W:0] way_count_t;

  // Line tag
  typedef struct packed {
    logic    valid;
    logic    filling;
    sa_t     sa;
    tenant_t tenant;
    logic    dirty;
    logic    version;
    logic    deleted;
    logic    locked;
    logic    rec_valid;
  } line_tag_t;

  // Work items of the decision stage
  typedef enum logic [3:0] {
    STAGE_LOOKUP  = 4'd0,
    STAGE_FILL    = 4'd1,
    STAGE_RELEASE = 4'd2,
    STAGE_LOCK    = 4'd3,
    STAGE_UNLOCK  = 4'd4,
    STAGE_INSTALL = 4'd5,
    STAGE_UPDATE  = 4'd6,
    STAGE_DELETE  = 4'd7,
    STAGE_EVICT   = 4'd8,
    STAGE_FLUSH   = 4'd9,
    STAGE_FOLLOW  = 4'd10,
    STAGE_END     = 4'd11
  } stage_op_e;

  typedef struct packed {
    stage_op_e kind;
    logic      retry;
    logic      refuse_blocked;
    pkt_desc_t desc;
    sa_t       sa;
    tenant_t   tenant;
    set_t      set;
    mshr_t     mshr;
  } stage_item_t;

  // Output toward the scheduler, kept in one queue so list moves stay ordered with enqueues
  typedef struct packed {
    logic         is_list_op;
    logic         drop;
    drop_reason_e drop_reason;
    list_kind_e   list;
    mshr_t        mshr;
    tenant_t      tenant;
    dir_e         dir;
    pkt_desc_t    desc;
  } sched_item_t;

  // Fields that live in the sequencing and statistics units
  typedef struct packed {
    tenant_t        tenant;
    seq_t           seq;
    replay_window_t window;
    life_count_t    life;
    stats_t         stats;
    life_limits_t   limits;
    logic           lease_expired;
  } slot_fields_t;

  // Each decoder reads only the bits of its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(input sa_t sa);
    return sa[CACHE_SET_W-1:0];
  endfunction

  // Byte strings are stored byte 0 first and held with byte 0 in the top bits
  function automatic logic [127:0] bytes16(input record_t record, input int unsigned offset);
    logic [127:0] value;
    for (int i = 0; i < 16; i++) begin
      value[127-8*i-:8] = record[8*(offset+i)+:8];
    end
    return value;
  endfunction

  function automatic logic [31:0] bytes4(input record_t record, input int unsigned offset);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) begin
      value[31-8*i-:8] = record[8*(offset+i)+:8];
    end
    return value;
  endfunction

  function automatic record_t put16(input record_t record, input int unsigned offset,
                                    input logic [127:0] value);
    record_t result = record;
    for (int i = 0; i < 16; i++) begin
      result[8*(offset+i)+:8] = value[127-8*i-:8];
    end
    return result;
  endfunction

  function automatic record_t put4(input record_t record, input int unsigned offset,
                                   input logic [31:0] value);
    record_t result = record;
    for (int i = 0; i < 4; i++) begin
      result[8*(offset+i)+:8] = value[31-8*i-:8];
    end
    return result;
  endfunction

  // Record valid under the current epoch and not deleted
  function automatic logic record_usable(input record_t record, input logic [31:0] epoch);
    logic [7:0] flags;
    flags = record[8*CTX_OFF_FLAGS+:8];
    return record[8*CTX_OFF_VALID+:8] != 8'd0 && record[8*CTX_OFF_EPOCH+:32] == epoch &&
        !flags[CTX_FLAG_DELETED];
  endfunction

  function automatic tenant_t record_tenant(input record_t record);
    return record[8*CTX_OFF_TENANT+:TENANT_W];
  endfunction

  // Decode the crypto context of a record
  function automatic crypto_ctx_t decode_crypto(input record_t record, input logic dispatch_valid);
    crypto_ctx_t ctx;
    logic [7:0] flags;
    logic [7:0] suite_mode;
    flags = record[8*CTX_OFF_FLAGS+:8];
    suite_mode = record[8*CTX_OFF_SUITE_MODE+:8];
    ctx = '0;
    ctx.cfg.valid = dispatch_valid;
    ctx.cfg.epoch = record[8*CTX_OFF_EPOCH+:32];
    ctx.cfg.tenant = record_tenant(record);
    ctx.cfg.dir = dir_e'(flags[CTX_FLAG_DIR_IN]);
    ctx.cfg.suite = suite_mode_suite(suite_mode);
    ctx.cfg.mode = mode_e'(suite_mode[SUITE_MODE_MODE_LSB+:2]);
    ctx.cfg.natt = flags[CTX_FLAG_NATT];
    ctx.cfg.esn = flags[CTX_FLAG_ESN];
    ctx.cfg.window = record[8*CTX_OFF_WINDOW+:WINDOW_SIZE_W];
    ctx.cfg.spi = record[8*CTX_OFF_SPI+:32];
    ctx.cfg.salt = bytes4(record, CTX_OFF_SALT);
    ctx.cfg.udp_src_port = record[8*CTX_OFF_UDP_SRC+:16];
    ctx.cfg.udp_dst_port = record[8*CTX_OFF_UDP_DST+:16];
    ctx.cfg.ttl = record[8*CTX_OFF_TTL+:8];
    ctx.cfg.dscp = record[8*CTX_OFF_DSCP+:6];
    ctx.cfg.tunnel_src = bytes16(record, CTX_OFF_TUNNEL_SRC);
    ctx.cfg.tunnel_dst = bytes16(record, CTX_OFF_TUNNEL_DST);
    for (int k = 0; k < AES_ROUND_KEYS; k++) begin
      ctx.round_keys[k] = bytes16(record, CTX_OFF_ROUND_KEYS + 16 * k);
    end
    for (int k = 0; k < H_POWERS; k++) begin
      ctx.h_powers[k] = bytes16(record, CTX_OFF_H_POWERS + 16 * k);
    end
    ctx.limits.bytes_soft = record[8*CTX_OFF_LIFE_LIMITS+:64];
    ctx.limits.bytes_hard = record[8*(CTX_OFF_LIFE_LIMITS+8)+:64];
    ctx.limits.packets_soft = record[8*(CTX_OFF_LIFE_LIMITS+16)+:64];
    ctx.limits.packets_hard = record[8*(CTX_OFF_LIFE_LIMITS+24)+:64];
    ctx.deleted = 1'b0;
    return ctx;
  endfunction

  // Decode the per-slot fields of a record for the tenant that filled it
  function automatic slot_fields_t decode_fields(input record_t record, input tenant_t owner);
    slot_fields_t fields;
    logic [7:0] flags;
    flags = record[8*CTX_OFF_FLAGS+:8];
    fields.tenant = owner;
    fields.seq = record[8*CTX_OFF_SEQ_LEASE+:64];
    fields.window.top = record[8*CTX_OFF_WINDOW_TOP+:64];
    fields.window.bitmap = record[8*CTX_OFF_WINDOW_BITMAP+:WINDOW_MAX];
    fields.life.bytes = record[8*CTX_OFF_LIFE_COUNT+:64];
    fields.life.packets = record[8*(CTX_OFF_LIFE_COUNT+8)+:64];
    fields.life.soft_raised = flags[CTX_FLAG_SOFT_RAISED];
    fields.life.hard_expired = flags[CTX_FLAG_HARD_EXPIRED];
    fields.stats = record[8*CTX_OFF_STATS+:STATS_W];
    fields.limits = decode_crypto(record, 1'b1).limits;
    fields.lease_expired = flags[CTX_FLAG_LEASE_EXPIRED];
    return fields;
  endfunction

  // Build the record written back to host memory
  function automatic record_t encode_record(input crypto_ctx_t ctx, input slot_fields_t fields,
                                            input logic valid, input logic deleted);
    record_t record;
    logic [7:0] flags;
    logic long_key;
    long_key = ctx.cfg.suite inside {SUITE_GCM256, SUITE_GMAC256, SUITE_CHACHA};
    flags = '0;
    flags[CTX_FLAG_DIR_IN] = ctx.cfg.dir == DIR_IN;
    flags[CTX_FLAG_NATT] = ctx.cfg.natt;
    flags[CTX_FLAG_ESN] = ctx.cfg.esn;
    flags[CTX_FLAG_DELETED] = deleted;
    flags[CTX_FLAG_HARD_EXPIRED] = fields.life.hard_expired;
    flags[CTX_FLAG_SOFT_RAISED] = fields.life.soft_raised;
    flags[CTX_FLAG_LEASE_EXPIRED] = fields.lease_expired;
    record = '0;
    record[8*CTX_OFF_VALID+:8] = {7'd0, valid};
    record[8*CTX_OFF_TENANT+:8] = 8'(ctx.cfg.tenant);
    record[8*CTX_OFF_FLAGS+:8] = flags;
    record[8*CTX_OFF_SUITE_MODE+:8] = suite_mode_byte(ctx.cfg.suite, ctx.cfg.mode);
    record[8*CTX_OFF_EPOCH+:32] = ctx.cfg.epoch;
    record[8*CTX_OFF_SPI+:32] = ctx.cfg.spi;
    record = put4(record, CTX_OFF_SALT, ctx.cfg.salt);
    record[8*CTX_OFF_WINDOW+:16] = 16'(ctx.cfg.window);
    record[8*CTX_OFF_UDP_SRC+:16] = ctx.cfg.udp_src_port;
    record[8*CTX_OFF_UDP_DST+:16] = ctx.cfg.udp_dst_port;
    record[8*CTX_OFF_TTL+:8] = ctx.cfg.ttl;
    record[8*CTX_OFF_DSCP+:8] = 8'(ctx.cfg.dscp);
    record = put16(record, CTX_OFF_TUNNEL_SRC, ctx.cfg.tunnel_src);
    record = put16(record, CTX_OFF_TUNNEL_DST, ctx.cfg.tunnel_dst);

    // The cipher key is the first round key, or the first two for a 256-bit key
    record = put16(record, CTX_OFF_KEY, ctx.round_keys[0]);
    record = put16(record, CTX_OFF_KEY + 16, long_key ? ctx.round_keys[1] : '0);

    for (int k = 0; k < AES_ROUND_KEYS; k++) begin
      record = put16(record, CTX_OFF_ROUND_KEYS + 16 * k, ctx.round_keys[k]);
    end
    for (int k = 0; k < H_POWERS; k++) begin
      record = put16(record, CTX_OFF_H_POWERS + 16 * k, ctx.h_powers[k]);
    end
    record[8*CTX_OFF_LIFE_LIMITS+:64] = ctx.limits.bytes_soft;
    record[8*(CTX_OFF_LIFE_LIMITS+8)+:64] = ctx.limits.bytes_hard;
    record[8*(CTX_OFF_LIFE_LIMITS+16)+:64] = ctx.limits.packets_soft;
    record[8*(CTX_OFF_LIFE_LIMITS+24)+:64] = ctx.limits.packets_hard;
    record[8*CTX_OFF_LIFE_COUNT+:64] = fields.life.bytes;
    record[8*(CTX_OFF_LIFE_COUNT+8)+:64] = fields.life.packets;
    record[8*CTX_OFF_SEQ_LEASE+:64] = fields.seq;
    record[8*CTX_OFF_WINDOW_TOP+:64] = fields.window.top;
    record[8*CTX_OFF_WINDOW_BITMAP+:WINDOW_MAX] = fields.window.bitmap;
    record[8*CTX_OFF_STATS+:STATS_W] = fields.stats;
    return record;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Age order touch: the used way becomes youngest
  function automatic logic [CACHE_WAYS-1:0][LRU_W-1:0] lru_touch(
      input logic [CACHE_WAYS-1:0][LRU_W-1:0] ages, input way_t way);
    logic [CACHE_WAYS-1:0][LRU_W-1:0] result;
    for (int v = 0; v < CACHE_WAYS; v++) begin
      if (way_t'(v) == way) begin
        result[v] = '0;
      end else if (ages[v] < ages[way]) begin
        result[v] = ages[v] + 1'b1;
      end else begin
        result[v] = ages[v];
      end
    end
    return result;
  endfunction

endpackage
