// Context cache test environment
module tb_cache_env
  import mcx_pkg::*;
#(
    // Set when the bench attaches the sequencing unit in place of its model
    parameter bit SequencingUnit = 1'b0
) (
    input logic clk,
    output logic rst_n,
    output logic [31:0] ctx_epoch,
    output logic [23:0] cold_time,
    output logic [CACHE_WAY_W:0] set_way_limit,
    mcx_desc_if.source lookup,
    mcx_desc_if.source retry,
    mcx_enq_if.sink enq,
    mcx_list_op_if.sink list_op,
    mcx_unpin_if.source unpin,
    mcx_ctx_rd_if.client dispatch,
    mcx_cache_cmd_if.client cmd,
    mcx_tenant_cfg_if.source tenant_cfg,
    mcx_mem_rd_if.server fill_mem,
    mcx_mem_wr_if.server wb_mem,
    mcx_slot_fill_if.unit_models slot_fill,
    mcx_slot_wb_if.unit_models slot_wb,
    mcx_event_if.sink events,
    input logic [TENANTS-1:0][DIRS-1:0][15:0] looked_up_count,
    output logic [31:0] seq_lease,
    mcx_mem_wr_if.server lease_mem,
    mcx_event_if.sink seq_events
);

  localparam logic [31:0] Epoch = 32'h0000_5a01;
  localparam logic [63:0] CtxBase = 64'h0010_0000;
  localparam int unsigned RecordBits = CTX_RECORD_BYTES * 8;
  localparam int unsigned WatchdogCycles = 400000;
  localparam logic [31:0] LeaseLength = 32'd64;
  localparam int LeaseOffset = 504;

  typedef logic [RecordBits-1:0] record_t;

  // Host memory
  record_t host[int];
  int read_count[int];
  int write_count[int];
  int writes_inflight[int];

  typedef struct {
    int id;
    int sa;
    int error_beat;
    longint due;
  } read_job_t;
  read_job_t reads[$];
  typedef struct {
    int sa;
    record_t data;
    longint due;
  } write_job_t;
  write_job_t writes[$];
  longint cycle;
  int latency_min = 200;
  int latency_max = 2000;
  int write_latency_min = 200;
  int write_latency_max = 2000;

  // Error responses to give: fills and write-backs still to fail, per SA
  int fill_errors[int];
  int write_errors[int];
  logic fill_failed[int];
  int record_fills[int];

  // Blocked SA model: set by a failed write-back, cleared by a deleted record written OKAY and
  // by an install, all cleared by reset
  logic blocked[int];

  // Events from the cache
  typedef struct {
    event_type_e kind;
    mem_access_e access;
    int sa;
    int tenant;
  } seen_event_t;
  seen_event_t seen_events[$];

  // Fields held by the sequencing and statistics models
  logic [63:0] field_seq[SLOTS];
  replay_window_t field_window[SLOTS];
  life_count_t field_life[SLOTS];
  logic [COUNTERS*64-1:0] field_stats[SLOTS];
  logic field_lease_expired[SLOTS];

  // Slot whose write-back finds a lease renewal in flight that fails: the sequencing answer waits
  // for the response, which expires the SA in the statistics unit just before the answer
  int renewal_error_slot = -1;
  logic stats_filled;

  // Scheduler model
  pkt_desc_t queue[TENANTS][$];
  pkt_desc_t mshr_list[MSHRS][$];
  pkt_desc_t pending[TENANTS][$];
  pkt_desc_t retry_out[$];
  logic [TENANTS-1:0] hold_tenant;
  int dispatch_percent = 60;

  // Expected order and results
  int next_sent[int];
  int next_seen[int];
  int sent_total;
  int seen_total;
  int unpinned_total;
  int errors;
  int last_slot[int];
  int last_version[int];
  logic [127:0] expect_key[int];
  logic expect_valid[int];

  typedef struct {
    pkt_desc_t desc;
    longint due;
  } read_wait_t;
  read_wait_t ctx_waits[$];
  typedef struct {
    slot_t  slot;
    logic   version;
    longint due;
  } unpin_job_t;
  unpin_job_t unpins[$];

  string test_name;

  // Time from send to the tenant queue or a parked list, per tenant
  longint sent_at[longint];
  longint queue_wait_max[TENANTS];
  longint queue_wait_sum[TENANTS];
  int queue_wait_count[TENANTS];
  int pending_parks[TENANTS];
  int fills_served[TENANTS];

  // Parks that neither the tenant's MSHR cap nor its own parked packets explain. The tenant's
  // MSHRs are counted by their lists, which is exact only for a tenant that sends no commands. A
  // parked packet counts until its retry is decided, as in the cache's pending count.
  int mshr_cap_of[TENANTS];
  int parked_held[TENANTS];
  logic parked_key[longint];
  int parks_below_cap[TENANTS];
  int mshr_lists_max[TENANTS];

  function automatic int mshr_lists_of(input int tenant);
    int lists;
    lists = 0;
    foreach (mshr_list[m]) begin
      if (mshr_list[m].size() != 0 && int'(mshr_list[m][0].pkt.tenant) == tenant) lists++;
    end
    return lists;
  endfunction

  // Tests of SAs shared by tenants number and order the packets of each SA, tenant and direction
  // on their own, since each of those goes to its own queue
  logic order_by_owner = 1'b0;
  logic check_outcome = 1'b0;

  function automatic int order_key(input pkt_desc_t d);
    if (!order_by_owner) return int'(d.pkt.sa);
    return int'(d.pkt.sa) + 16384 * (2 * int'(d.pkt.tenant) + int'(d.pkt.dir) + 1);
  endfunction

  function automatic longint packet_key(input pkt_desc_t d);
    return longint'(order_key(d)) * 64'd1048576 + longint'({d.pkt.head, d.pkt.tail});
  endfunction

  // Stop at the hundredth error, because a fault that repeats every cycle would fill the disk
  function automatic void fail(input string text);
    $display("ERROR at cycle %0d: %s", cycle, text);
    errors++;
    if (errors >= 100) begin
      $display("TEST FAILED: stopped after %0d errors", errors);
      $finish;
    end
  endfunction

  // Records written from the layout in the specification
  function automatic logic [127:0] key_of(input int sa, input int generation);
    return {32'(sa), 32'(generation), 32'hc0de_0000 + 32'(sa), 32'h1234_5678};
  endfunction

  function automatic record_t make_record(input int sa, input int tenant, input logic [31:0] epoch,
                                          input logic valid, input int generation);
    record_t r;
    logic [127:0] key;
    r = '0;
    r[8*0+:8] = {7'd0, valid};
    r[8*1+:8] = 8'(tenant);
    r[8*2+:8] = 8'h06;
    r[8*3+:8] = 8'h01;
    r[8*4+:32] = epoch;
    r[8*8+:32] = 32'h1000 + 32'(sa);
    r[8*12+:32] = 32'hdead_0000 + 32'(sa);
    r[8*16+:16] = 16'd64;
    for (int k = 0; k < 15; k++) begin
      key = key_of(sa, generation) ^ {120'd0, 8'(k)};
      for (int i = 0; i < 16; i++) begin
        r[8*(128+16*k+i)+:8] = key[127-8*i-:8];
        if (k < 2) begin
          r[8*(64+16*k+i)+:8] = key[127-8*i-:8];
        end
      end
    end
    for (int i = 0; i < 64; i++) begin
      r[8*(384+i)+:8] = 8'(sa + i);
    end
    r[8*504+:64] = 64'd1000 + 64'(sa);
    r[8*512+:64] = 64'd77;
    r[8*704+:64] = 64'(sa) * 3;
    return r;
  endfunction

  // Record of an installed context, laid out as the specification's record table
  function automatic record_t record_of_context(input crypto_ctx_t ctx, input logic [63:0] seq);
    record_t r;
    logic long_key;
    long_key = ctx.cfg.suite inside {SUITE_GCM256, SUITE_GMAC256, SUITE_CHACHA};
    r = '0;
    r[8*0+:8] = 8'd1;
    r[8*1+:8] = 8'(ctx.cfg.tenant);
    r[8*2+:8] = {5'd0, ctx.cfg.esn, ctx.cfg.natt, ctx.cfg.dir == DIR_IN};
    r[8*3+:8] = ctx.cfg.suite == SUITE_CHACHA ? {3'd0, 1'b1, 2'(ctx.cfg.mode), 2'd0} :
        {4'd0, 2'(ctx.cfg.mode), 2'(ctx.cfg.suite)};
    r[8*4+:32] = ctx.cfg.epoch;
    r[8*8+:32] = ctx.cfg.spi;
    for (int i = 0; i < 4; i++) r[8*(12+i)+:8] = ctx.cfg.salt[31-8*i-:8];
    r[8*16+:16] = 16'(ctx.cfg.window);
    r[8*18+:16] = ctx.cfg.udp_src_port;
    r[8*20+:16] = ctx.cfg.udp_dst_port;
    r[8*22+:8]  = ctx.cfg.ttl;
    r[8*23+:8]  = 8'(ctx.cfg.dscp);
    for (int i = 0; i < 16; i++) begin
      r[8*(32+i)+:8] = ctx.cfg.tunnel_src[127-8*i-:8];
      r[8*(48+i)+:8] = ctx.cfg.tunnel_dst[127-8*i-:8];
      r[8*(64+i)+:8] = ctx.round_keys[0][127-8*i-:8];
      r[8*(80+i)+:8] = long_key ? ctx.round_keys[1][127-8*i-:8] : 8'd0;
      for (int k = 0; k < 15; k++) r[8*(128+16*k+i)+:8] = ctx.round_keys[k][127-8*i-:8];
      for (int k = 0; k < 4; k++) r[8*(384+16*k+i)+:8] = ctx.h_powers[k][127-8*i-:8];
    end
    r[8*448+:64] = ctx.limits.bytes_soft;
    r[8*456+:64] = ctx.limits.bytes_hard;
    r[8*464+:64] = ctx.limits.packets_soft;
    r[8*472+:64] = ctx.limits.packets_hard;
    r[8*504+:64] = seq;
    return r;
  endfunction

  // Host memory read side: out of order by ID, with beats of open bursts interleaved
  typedef struct {
    int id;
    int beat;
    int error_beat;
    record_t data;
  } stream_t;
  stream_t streams[$];
  int presented = -1;
  int last_presented = -1;
  int interleaved = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      streams.delete();
      presented = -1;
      fill_mem.resp_valid <= 1'b0;
    end else begin
      if (fill_mem.req_valid && fill_mem.req_ready) begin
        read_job_t job;
        job.id = int'(fill_mem.req_id);
        job.sa = int'((fill_mem.req_addr - CtxBase) >> 10);
        job.due = cycle + $urandom_range(latency_max, latency_min);
        job.error_beat = -1;
        if (fill_errors.exists(job.sa) && fill_errors[job.sa] > 0) begin
          fill_errors[job.sa]--;
          job.error_beat = $urandom_range(15, 0);
          $display("cycle %0d: fill of SA %0d will fail on beat %0d", cycle, job.sa,
                   job.error_beat);
        end
        fill_failed[job.sa] = job.error_beat >= 0;
        if (fill_mem.req_beats != 8'd16) fail("fill burst is not 16 beats");
        if (writes_inflight.exists(job.sa) && writes_inflight[job.sa] > 0) begin
          fail($sformatf("fill of SA %0d while its write-back is in flight", job.sa));
        end
        foreach (reads[i]) if (reads[i].id == job.id) fail($sformatf("read ID %0d reused", job.id));
        foreach (streams[i])
        if (streams[i].id == job.id) fail($sformatf("read ID %0d reused", job.id));
        reads.push_back(job);
        read_count[job.sa] = read_count.exists(job.sa) ? read_count[job.sa] + 1 : 1;
      end

      // Retire the beat taken this cycle
      if (fill_mem.resp_valid && fill_mem.resp_ready) begin
        foreach (streams[i]) begin
          if (streams[i].id == presented) begin
            streams[i].beat++;
            if (streams[i].beat == 16) streams.delete(i);
            break;
          end
        end
        presented = -1;
      end

      // Open bursts whose latency has passed, reading memory as it is now
      for (int i = 0; i < reads.size(); i++) begin
        if (reads[i].due <= cycle && $urandom_range(3, 0) == 0) begin
          stream_t opened;
          opened.id = reads[i].id;
          opened.beat = 0;
          opened.error_beat = reads[i].error_beat;
          opened.data = host.exists(reads[i].sa) ? host[reads[i].sa] : '0;
          streams.push_back(opened);
          reads.delete(i);
          break;
        end
      end

      // Offer a beat of a random open burst, held until taken
      if (presented < 0) begin
        fill_mem.resp_valid <= 1'b0;
        if (streams.size() != 0 && $urandom_range(4, 0) != 0) begin
          int pick;
          pick = $urandom_range(streams.size() - 1, 0);
          presented = streams[pick].id;
          if (last_presented >= 0 && last_presented != presented) interleaved++;
          last_presented = presented;
          fill_mem.resp_valid <= 1'b1;
          fill_mem.resp_id <= MSHR_W'(streams[pick].id);
          fill_mem.resp_data <= streams[pick].data[512*streams[pick].beat+:512];
          fill_mem.resp_last <= streams[pick].beat == 15;
          fill_mem.resp_error <= streams[pick].beat == streams[pick].error_beat;
        end
      end
    end
  end

  always @(posedge clk) fill_mem.req_ready <= rst_n && ($urandom_range(3, 0) != 0);

  // Host memory write side, answered in order
  record_t write_data;
  int write_sa;
  int write_beat;
  logic write_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      writes.delete();
      writes_inflight.delete();
      write_open <= 1'b0;
      wb_mem.done_valid <= 1'b0;
    end else begin
      wb_mem.done_valid <= 1'b0;
      if (wb_mem.req_valid && wb_mem.req_ready) begin
        write_open <= 1'b1;
        write_sa = int'((wb_mem.req_addr - CtxBase) >> 10);
        write_beat = 0;
        writes_inflight[write_sa] = writes_inflight.exists(write_sa) ?
            writes_inflight[write_sa] + 1 : 1;
      end
      if (wb_mem.data_valid && wb_mem.data_ready) begin
        write_job_t job;
        write_data[512*write_beat+:512] = wb_mem.data;
        if (wb_mem.data_last != (write_beat == 15)) fail("write-back last beat misplaced");
        if (wb_mem.data_strb != '1) fail("write-back strobe not full");
        write_beat++;
        if (wb_mem.data_last) begin
          write_open <= 1'b0;
          job.sa   = write_sa;
          job.data = write_data;
          job.due  = cycle + $urandom_range(write_latency_max, write_latency_min);
          if (writes.size() != 0 && writes[$].due >= job.due) job.due = writes[$].due + 1;
          writes.push_back(job);
        end
      end
      if (writes.size() != 0 && writes[0].due <= cycle) begin
        logic error;
        error = write_errors.exists(writes[0].sa) && write_errors[writes[0].sa] > 0;
        check_write(writes[0].sa, writes[0].data);
        if (error) begin
          write_errors[writes[0].sa]--;
          blocked[writes[0].sa] = 1'b1;
          $display("cycle %0d: write-back of SA %0d answered with an error", cycle, writes[0].sa);
        end else begin
          host[writes[0].sa] = writes[0].data;
          if (writes[0].data[8*2+3]) blocked[writes[0].sa] = 1'b0;
        end
        writes_inflight[writes[0].sa]--;
        write_count[writes[0].sa] = write_count.exists(writes[0].sa) ?
            write_count[writes[0].sa] + 1 : 1;
        writes.pop_front();
        wb_mem.done_valid <= 1'b1;
        wb_mem.done_error <= error;
      end
    end
  end

  always @(posedge clk) begin
    logic open_next;
    open_next = (write_open || (wb_mem.req_valid && wb_mem.req_ready)) &&
        !(wb_mem.data_valid && wb_mem.data_ready && wb_mem.data_last);
    wb_mem.req_ready  <= rst_n && !open_next && ($urandom_range(1, 0) == 0);
    wb_mem.data_ready <= rst_n && open_next && ($urandom_range(3, 0) != 0);
  end

  // Lease writes of the sequencing unit: one beat at record offset 448 with the strobes of bytes
  // 56 to 63, answered in order. An OKAY answer stores the lease in the record.
  typedef struct {
    int sa;
    logic [63:0] value;
    logic error;
    longint due;
  } lease_job_t;
  lease_job_t lease_jobs[$];
  lease_job_t lease_log[$];
  int lease_errors[int];
  logic lease_addr_open;
  int lease_sa;

  always @(posedge clk) begin
    lease_mem.req_ready  <= rst_n && ($urandom_range(3, 0) != 0);
    lease_mem.data_ready <= rst_n && ($urandom_range(3, 0) != 0);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lease_jobs.delete();
      lease_addr_open = 1'b0;
      lease_mem.done_valid <= 1'b0;
      lease_mem.done_error <= 1'b0;
    end else begin
      lease_mem.done_valid <= 1'b0;
      if (lease_mem.req_valid && lease_mem.req_ready) begin
        if (lease_addr_open) fail("second lease address before its data");
        if (lease_mem.req_beats != 1)
          fail($sformatf("lease write of %0d beats", lease_mem.req_beats));
        if ((lease_mem.req_addr - CtxBase) % CTX_RECORD_BYTES != 448)
          fail($sformatf("lease write at 0x%0h", lease_mem.req_addr));
        lease_sa = int'((lease_mem.req_addr - CtxBase) >> 10);
        lease_addr_open = 1'b1;
      end
      if (lease_mem.data_valid && lease_mem.data_ready) begin
        lease_job_t job;
        if (!lease_addr_open) fail("lease data before its address");
        if (lease_mem.data_strb != 64'hff00_0000_0000_0000) fail("lease strobes wrong");
        if (!lease_mem.data_last) fail("lease beat without last");
        job.sa = lease_sa;
        job.value = lease_mem.data[511:448];
        job.error = lease_errors.exists(lease_sa) && lease_errors[lease_sa] > 0;
        if (job.error) lease_errors[lease_sa]--;
        job.due = cycle + $urandom_range(write_latency_max, write_latency_min);
        $display("cycle %0d: lease write of %0d to SA %0d%s", cycle, job.value, job.sa,
                 job.error ? ", to be answered with an error" : "");
        lease_jobs.push_back(job);
        lease_log.push_back(job);
        lease_addr_open = 1'b0;
      end
      if (lease_jobs.size() != 0 && lease_jobs[0].due <= cycle) begin
        lease_mem.done_valid <= 1'b1;
        lease_mem.done_error <= lease_jobs[0].error;
        if (!lease_jobs[0].error && host.exists(lease_jobs[0].sa))
          host[lease_jobs[0].sa][8*LeaseOffset+:64] = lease_jobs[0].value;
        void'(lease_jobs.pop_front());
      end
    end
  end

  // Expected record bytes of a write-back
  record_t expect_record[int];
  function automatic void check_write(input int sa, input record_t data);
    record_t want;
    if (!expect_record.exists(sa)) begin
      fail($sformatf("write-back of SA %0d that was never filled", sa));
      return;
    end
    want = expect_record[sa];
    if (data !== want) begin
      for (int i = 0; i < CTX_RECORD_BYTES; i++) begin
        if (data[8*i+:8] !== want[8*i+:8]) begin
          fail($sformatf(
               "write-back of SA %0d byte %0d is %02x, expected %02x",
               sa,
               i,
               data[8*i+:8],
               want[8*i+:8]
               ));
          break;
        end
      end
    end
  endfunction

  // Sequencing and statistics models
  int wb_seq_delay;
  logic [1:0] wb_stats_delay;
  slot_t wb_seq_slot;
  slot_t wb_stats_slot;
  logic model_seq_ready;
  logic model_seq_resp_valid;
  always @(posedge clk) begin
    model_seq_ready <= rst_n && ($urandom_range(2, 0) != 0);
    slot_fill.stats_ready <= rst_n && ($urandom_range(2, 0) != 0);
  end
  assign slot_wb.stats_req_ready = rst_n && wb_stats_delay == 0;
  assign slot_wb.life = field_life[wb_stats_slot];
  if (!SequencingUnit) begin : g_seq_model
    assign slot_fill.seq_ready = model_seq_ready;
    assign slot_wb.seq_req_ready = rst_n && wb_seq_delay == 0;
    assign slot_wb.seq_resp_valid = model_seq_resp_valid;
    assign slot_wb.seq = field_seq[wb_seq_slot];
    assign slot_wb.window = field_window[wb_seq_slot];
    assign slot_wb.lease_expired = field_lease_expired[wb_seq_slot];
  end
  assign slot_wb.stats = field_stats[wb_stats_slot];

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_seq_delay <= 0;
      stats_filled <= 1'b0;
      wb_stats_delay <= 0;
      model_seq_resp_valid <= 1'b0;
      slot_wb.stats_resp_valid <= 1'b0;
    end else begin
      if (slot_fill.seq_valid && slot_fill.seq_ready && slot_fill.from_record) begin
        record_fills[slot_fill.sa] = record_fills.exists(slot_fill.sa) ?
            record_fills[slot_fill.sa] + 1 : 1;
      end
      if (slot_fill.seq_valid && slot_fill.seq_ready) begin
        field_seq[slot_fill.slot] <= slot_fill.seq;
        field_window[slot_fill.slot] <= slot_fill.window;
        field_lease_expired[slot_fill.slot] <= slot_fill.lease_expired;
        if (slot_fill.lease_expired && !stats_filled)
          fail($sformatf("slot %0d expired on a lease error filled into sequencing first",
               slot_fill.slot));
      end
      if (slot_fill.seq_valid && slot_fill.seq_ready) begin
        stats_filled <= 1'b0;
      end else if (slot_fill.stats_valid && slot_fill.stats_ready) begin
        stats_filled <= 1'b1;
      end
      if (slot_fill.stats_valid && slot_fill.stats_ready) begin
        field_life[slot_fill.slot] <= slot_fill.life;
        if (!slot_fill.life_only) field_stats[slot_fill.slot] <= slot_fill.stats;
      end
      model_seq_resp_valid     <= wb_seq_delay == 1;
      slot_wb.stats_resp_valid <= wb_stats_delay == 1;
      if (wb_seq_delay != 0) wb_seq_delay <= wb_seq_delay - 1;
      if (wb_stats_delay != 0) wb_stats_delay <= wb_stats_delay - 1;
      if (wb_seq_delay == 1 && int'(wb_seq_slot) == renewal_error_slot) begin
        field_life[wb_seq_slot].hard_expired <= 1'b1;
        field_lease_expired[wb_seq_slot] <= 1'b1;
        renewal_error_slot <= -1;
      end
      if (slot_wb.seq_req_valid && slot_wb.seq_req_ready) begin
        wb_seq_delay <= int'(slot_wb.req_slot) == renewal_error_slot ? 40 : 2;
        wb_seq_slot  <= slot_wb.req_slot;
      end
      if (slot_wb.stats_req_valid && slot_wb.stats_req_ready) begin
        wb_stats_delay <= 2;
        wb_stats_slot  <= slot_wb.req_slot;
      end
    end
  end

  // Outcome of a record by the drop rules: unusable first, then another tenant's
  function automatic drop_reason_e record_drop(input int sa, input int tenant);
    record_t r;
    r = host.exists(sa) ? host[sa] : '0;
    if (r[8*0+:8] == 8'd0 || r[8*4+:32] != ctx_epoch || r[8*2+3]) return DROP_SA_INVALID;
    if (int'(r[8*1+:8]) != tenant) return DROP_OWNERSHIP;
    return DROP_NONE;
  endfunction

  // Tenant of the line a fill leaves: the record's own tenant when the record is usable, else the
  // tenant that missed
  function automatic int line_tenant(input int sa, input int tenant);
    record_t r;
    r = host.exists(sa) ? host[sa] : '0;
    if (record_drop(sa, int'(r[8*1+:8])) == DROP_NONE) return int'(r[8*1+:8]);
    return tenant;
  endfunction

  function automatic logic is_blocked(input int sa);
    return blocked.exists(sa) && blocked[sa];
  endfunction

  // Packets parked on a fill of an unusable record move as drops, under the record's reason
  // A list parked on a command's lock moves with the line as the command left it
  int dropped_splices;
  logic commanded[int];
  function automatic void check_splice(input pkt_desc_t first, input logic drop,
                                       input drop_reason_e reason);
    drop_reason_e want;
    int sa;
    sa   = int'(first.pkt.sa);
    want = record_drop(sa, int'(first.pkt.tenant));
    if (fill_failed.exists(sa) && fill_failed[sa]) begin
      if (!drop || reason != DROP_SA_INVALID) begin
        fail($sformatf(
             "splice of SA %0d after a failed fill: drop %0b reason %s", sa, drop, reason.name()));
      end
    end else if (is_blocked(sa) && (!commanded.exists(sa) || drop)) begin
      if (!drop || reason != DROP_SA_INVALID) begin
        fail($sformatf(
             "splice of blocked SA %0d: drop %0b reason %s", sa, drop, reason.name()));
      end
    end else if (want == DROP_NONE && drop) begin
      fail($sformatf("splice of usable SA %0d marked as drops under %s", sa, reason.name()));
    end else if (want != DROP_NONE && (drop || !commanded.exists(
            sa
        )) && (!drop || reason != want)) begin
      fail($sformatf(
           "splice of SA %0d: drop %0b reason %s, expected drop under %s",
           sa,
           drop,
           reason.name(),
           want.name()
           ));
    end
    if (drop) dropped_splices++;
  endfunction

  // Outcome of a dispatched packet by the drop rules alone, for tests without commands that change
  // records, failed fills or blocked SAs
  int outcome_count[TENANTS][3];
  function automatic void check_outcome_of(input pkt_desc_t d);
    drop_reason_e want;
    if (d.action == ACTION_BYPASS) return;
    want = record_drop(int'(d.pkt.sa), int'(d.pkt.tenant));
    if (want == DROP_NONE) begin
      outcome_count[d.pkt.tenant][0]++;
      if (d.action != ACTION_APPLY)
        fail($sformatf("packet of tenant %0d on SA %0d left as %s under %s, expected to apply",
                       d.pkt.tenant, d.pkt.sa, d.action.name(), d.drop_reason.name()));
    end else begin
      outcome_count[d.pkt.tenant][want == DROP_OWNERSHIP ? 1 : 2]++;
      if (d.action != ACTION_DROP || d.drop_reason != want)
        fail($sformatf("packet of tenant %0d on SA %0d left as %s under %s, expected a drop under %s",
                       d.pkt.tenant, d.pkt.sa, d.action.name(), d.drop_reason.name(),
                       want.name()));
    end
  endfunction

  // Event sinks of the cache and of the sequencing unit
  always @(posedge clk) begin
    events.ready <= rst_n && ($urandom_range(3, 0) != 0);
    seq_events.ready <= rst_n && ($urandom_range(3, 0) != 0);
  end

  function automatic void take_event(input event_t evt);
    seen_event_t seen;
    seen.kind = evt.kind;
    seen.access = evt.access;
    seen.sa = int'(evt.sa);
    seen.tenant = int'(evt.tenant);
    $display("cycle %0d: event %s access %s SA %0d tenant %0d", cycle, seen.kind.name(),
             seen.access.name(), seen.sa, seen.tenant);
    seen_events.push_back(seen);
  endfunction

  always @(posedge clk) begin
    if (rst_n && events.valid && events.ready) take_event(events.evt);
    if (rst_n && seq_events.valid && seq_events.ready) take_event(seq_events.evt);
  end

  // Take the events of one access to one SA, and check their number and tenant
  task automatic expect_events(input mem_access_e access, input int sa, input int tenant,
                               input int number);
    int found;

    // The event may follow the command response by a few cycles, since its order is free
    for (int wait_cycles = 0; wait_cycles < 256; wait_cycles++) begin
      found = 0;
      foreach (seen_events[i]) if (seen_events[i].access == access && seen_events[i].sa == sa) found++;
      if (found >= number) break;
      @(posedge clk);
    end
    found = 0;
    for (int i = seen_events.size() - 1; i >= 0; i--) begin
      if (seen_events[i].access == access && seen_events[i].sa == sa) begin
        found++;
        if (seen_events[i].kind != EVT_MEM_ERROR) fail("memory error event of the wrong kind");
        if (seen_events[i].tenant != tenant) begin
          fail($sformatf(
               "event of SA %0d names tenant %0d, expected %0d", sa, seen_events[i].tenant, tenant
               ));
        end
        seen_events.delete(i);
      end
    end
    if (found != number) begin
      fail($sformatf("%0d %s events for SA %0d, expected %0d", found, access.name(), sa, number));
    end
  endtask

  // Scheduler model: lists, splices and retries
  logic stall_out = 1'b0;
  always @(posedge clk) begin
    enq.ready <= rst_n && !stall_out && ($urandom_range(4, 0) != 0);
    list_op.ready <= rst_n && !stall_out && ($urandom_range(2, 0) != 0);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (queue[t]) queue[t].delete();
      foreach (mshr_list[m]) mshr_list[m].delete();
      foreach (pending[t]) pending[t].delete();
      retry_out.delete();
      parked_key.delete();
      foreach (parked_held[t]) parked_held[t] = 0;
    end else begin
      if (enq.valid && enq.ready) begin
        if ($test$plusargs("trace"))
          $display(
              "cycle %0d enq t%0d sa %0d list %s mshr %0d slot %0d",
              cycle,
              enq.desc.pkt.tenant,
              enq.desc.pkt.sa,
              enq.list.name(),
              enq.mshr,
              enq.desc.slot
          );
        if (enq.list == LIST_PENDING) pending_parks[enq.desc.pkt.tenant]++;

        // Classify a park by the tenant's own MSHR lists and parked packets
        if (enq.list == LIST_PENDING) begin
          if (parked_held[enq.desc.pkt.tenant] == 0 &&
              mshr_lists_of(enq.desc.pkt.tenant) < mshr_cap_of[enq.desc.pkt.tenant])
            parks_below_cap[enq.desc.pkt.tenant]++;
          parked_held[enq.desc.pkt.tenant]++;
          parked_key[packet_key(enq.desc)] = 1'b1;
        end else if (parked_key.exists(packet_key(enq.desc))) begin
          parked_key.delete(packet_key(enq.desc));
          parked_held[enq.desc.pkt.tenant]--;
        end
        if (enq.list == LIST_QUEUE && sent_at.exists(packet_key(enq.desc))) begin
          longint waited;
          waited = cycle - sent_at[packet_key(enq.desc)];
          sent_at.delete(packet_key(enq.desc));
          queue_wait_sum[enq.desc.pkt.tenant] += waited;
          queue_wait_count[enq.desc.pkt.tenant]++;
          if (waited > queue_wait_max[enq.desc.pkt.tenant])
            queue_wait_max[enq.desc.pkt.tenant] = waited;
        end
        case (enq.list)
          LIST_QUEUE: queue[enq.desc.pkt.tenant].push_back(enq.desc);
          LIST_MSHR: mshr_list[enq.mshr].push_back(enq.desc);
          default: pending[enq.desc.pkt.tenant].push_back(enq.desc);
        endcase
        if (enq.list == LIST_MSHR && mshr_lists_of(enq.desc.pkt.tenant) >
            mshr_lists_max[enq.desc.pkt.tenant])
          mshr_lists_max[enq.desc.pkt.tenant] = mshr_lists_of(enq.desc.pkt.tenant);
      end
      if (list_op.valid && list_op.ready) begin
        if ($test$plusargs("trace"))
          $display(
              "cycle %0d listop %s t%0d mshr %0d",
              cycle,
              list_op.op.name(),
              list_op.tenant,
              list_op.mshr
          );
        if (list_op.op == LIST_OP_SPLICE_MSHR) begin
          fills_served[list_op.tenant]++;
          if (mshr_list[list_op.mshr].size() == 0) begin
            fail("splice of an empty MSHR list");
          end else begin
            check_splice(mshr_list[list_op.mshr][0], list_op.drop, list_op.drop_reason);
          end
          while (mshr_list[list_op.mshr].size() != 0) begin
            pkt_desc_t moved;
            moved = mshr_list[list_op.mshr].pop_front();
            if (moved.pkt.tenant != list_op.tenant || moved.pkt.dir != list_op.dir) begin
              fail($sformatf(
                   "packet of tenant %0d %s on SA %0d spliced into the queue of tenant %0d %s",
                   moved.pkt.tenant, moved.pkt.dir.name(), moved.pkt.sa, list_op.tenant,
                   list_op.dir.name()));
            end
            if (list_op.drop) begin
              moved.action = ACTION_DROP;
              moved.drop_reason = list_op.drop_reason;
            end
            queue[list_op.tenant].push_back(moved);
          end
        end else if (pending[list_op.tenant].size() != 0) begin
          retry_out.push_back(pending[list_op.tenant].pop_front());
        end
      end
      if (retry.valid && retry.ready) begin
        void'(retry_out.pop_front());
      end
    end
    retry.valid <= rst_n && retry_out.size() != 0;
    retry.desc  <= retry_out.size() != 0 ? retry_out[0] : '0;
  end

  // Dispatch, context check and commit
  always @(posedge clk) begin
    if (!rst_n) begin
      dispatch.req_valid <= 1'b0;
      ctx_waits.delete();
      unpins.delete();
      unpin.valid <= 1'b0;
    end else begin
      dispatch.req_valid <= 1'b0;
      unpin.valid <= 1'b0;
      if ($urandom_range(99, 0) < dispatch_percent) begin
        int t;
        t = $urandom_range(TENANTS - 1, 0);
        for (int k = 0; k < TENANTS; k++) begin
          int u;
          u = (t + k) % TENANTS;
          if (queue[u].size() != 0 && !hold_tenant[u]) begin
            pkt_desc_t d;
            read_wait_t w;
            int sa;
            d  = queue[u].pop_front();
            sa = int'(d.pkt.sa);
            if (int'({d.pkt.head, d.pkt.tail}) != next_seen[order_key(d)]) begin
              fail($sformatf(
                   "SA %0d packet %0d dispatched, expected %0d",
                   sa,
                   {
                     d.pkt.head, d.pkt.tail
                   },
                   next_seen[order_key(d)]
                   ));
            end
            next_seen[order_key(d)] = int'({d.pkt.head, d.pkt.tail}) + 1;
            if (check_outcome) check_outcome_of(d);
            seen_total++;
            last_slot[sa] = int'(d.slot);
            last_version[sa] = int'(d.version);
            if (d.action == ACTION_APPLY) begin
              dispatch.req_valid <= 1'b1;
              dispatch.req_slot <= d.slot;
              dispatch.req_version <= d.version;
              w.desc = d;
              w.due  = cycle + 2;
              ctx_waits.push_back(w);
            end
            break;
          end
        end
      end
      if (ctx_waits.size() != 0 && ctx_waits[0].due + 3 < cycle) fail("context response missing");
      if (dispatch.resp_valid) begin
        read_wait_t w;
        unpin_job_t j;
        int sa;
        if (ctx_waits.size() == 0) begin
          fail("context response without a request");
          w.desc = '0;
        end else begin
          w = ctx_waits.pop_front();
        end
        sa = int'(w.desc.pkt.sa);
        if (dispatch.resp_ctx.cfg.valid !== expect_valid[sa]) begin
          fail($sformatf(
               "SA %0d context valid %0b, expected %0b",
               sa,
               dispatch.resp_ctx.cfg.valid,
               expect_valid[sa]
               ));
        end else if (expect_valid[sa] && (dispatch.resp_ctx.cfg.spi != 32'h1000 + 32'(sa) ||
                                          dispatch.resp_ctx.round_keys[0] !== expect_key[sa])) begin
          fail($sformatf("SA %0d dispatched with the wrong context", sa));
        end
        // Advance the sequence model, and the record that a write-back must carry with it. The
        // sequencing unit, where attached, is given no numbers to take.
        if (!SequencingUnit && w.desc.pkt.dir == DIR_OUT) begin
          field_seq[w.desc.slot] = field_seq[w.desc.slot] + 1;
          if (expect_record.exists(sa)) expect_record[sa][8*504+:64] = field_seq[w.desc.slot];
        end
        j.slot = w.desc.slot;
        j.version = w.desc.version;
        j.due = cycle + $urandom_range(40, 5);
        unpins.push_back(j);
      end
      for (int i = 0; i < unpins.size(); i++) begin
        if (unpins[i].due <= cycle) begin
          unpin.valid <= 1'b1;
          unpin.slot <= unpins[i].slot;
          unpin.version <= unpins[i].version;
          unpins.delete(i);
          unpinned_total++;
          break;
        end
      end
    end
  end

  // Descriptor source
  pkt_desc_t send_q[$];
  int accepted[TENANTS][DIRS];
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (accepted[t, d]) accepted[t][d] = 0;
    end
    if (lookup.valid && lookup.ready) begin
      if (!rst_n) fail("lookup taken during reset");
      accepted[send_q[0].pkt.tenant][send_q[0].pkt.dir]++;
      void'(send_q.pop_front());
    end
    lookup.valid <= send_q.size() != 0;
    lookup.desc  <= send_q.size() != 0 ? send_q[0] : '0;
  end

  task automatic send(input int tenant, input int sa, input action_e action = ACTION_APPLY,
                      input dir_e dir = DIR_OUT);
    pkt_desc_t d;
    int number;
    d = '0;
    d.pkt.tenant = tenant_t'(tenant);
    d.pkt.sa = sa_t'(sa);
    d.pkt.sa_valid = 1'b1;
    d.pkt.dir = dir;
    number = next_sent.exists(order_key(d)) ? next_sent[order_key(d)] : 0;
    next_sent[order_key(d)] = number + 1;
    if (!next_seen.exists(order_key(d))) next_seen[order_key(d)] = 0;
    {d.pkt.head, d.pkt.tail} = 20'(number);
    d.action = action;
    send_q.push_back(d);
    sent_at[packet_key(d)] = cycle;
    sent_total++;
  endtask

  // Install an SA record in host memory
  task automatic put_record(input int sa, input int tenant, input logic [31:0] epoch = Epoch,
                            input logic valid = 1'b1);
    host[sa] = make_record(sa, tenant, epoch, valid, 0);
    expect_record[sa] = host[sa];
    expect_key[sa] = key_of(sa, 0);
    expect_valid[sa] = valid && epoch == Epoch;
  endtask

  task automatic set_tenant(input int tenant, input int mshr_cap, input int occupancy_cap);
    @(posedge clk);
    tenant_cfg.valid <= 1'b1;
    tenant_cfg.tenant <= tenant_t'(tenant);
    tenant_cfg.cfg <= '0;
    tenant_cfg.cfg.mshr_cap <= (MSHR_W + 1)'(mshr_cap);
    mshr_cap_of[tenant] = mshr_cap;
    tenant_cfg.cfg.occupancy_cap <= 11'(occupancy_cap);
    @(posedge clk);
    tenant_cfg.valid <= 1'b0;
  endtask

  logic last_blocked;
  crypto_ctx_t last_ctx;

  // Locks of SA_UPDATE and STATS_READ ask to be refused on a blocked SA
  logic refuse_blocked = 1'b0;

  task automatic command(input cache_op_e op, input int tenant, input int sa,
                         input crypto_ctx_t ctx, output cmd_status_e status, output slot_t slot);
    commanded[sa] = 1'b1;
    if (op == CACHE_OP_INSTALL) blocked[sa] = 1'b0;
    @(posedge clk);
    cmd.req_valid <= 1'b1;
    cmd.req_op <= op;
    cmd.req_tenant <= tenant_t'(tenant);
    cmd.req_sa <= sa_t'(sa);
    cmd.req_ctx <= ctx;
    cmd.req_refuse_blocked <= refuse_blocked;
    @(posedge clk);
    while (!cmd.req_ready) @(posedge clk);
    cmd.req_valid <= 1'b0;
    while (!cmd.resp_valid) @(posedge clk);
    status = cmd.resp_status;
    slot   = cmd.resp_slot;
    last_blocked = cmd.resp_blocked;
    last_ctx = cmd.resp_ctx;
    $display("cycle %0d: command %s on SA %0d gives %s in slot %0d", cycle, op.name(), sa,
             status.name(), slot);
  endtask

  task automatic wait_quiet(input int limit);
    int waited = 0;
    while ((seen_total != sent_total || unpins.size() != 0 || ctx_waits.size() != 0 ||
            writes.size() != 0 || reads.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (50) @(posedge clk);
  endtask

  // The cache sweeps its blocked store for 256 cycles after reset and takes nothing meanwhile,
  // so tests that time their stimulus wait for it
  task automatic reset_engine(input int settle = 260);
    blocked.delete();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (settle) @(posedge clk);
  endtask

  function automatic crypto_ctx_t new_context(input int sa, input int tenant, input int generation);
    crypto_ctx_t ctx;
    ctx = '0;
    ctx.cfg.valid = 1'b1;
    ctx.cfg.epoch = Epoch;
    ctx.cfg.tenant = tenant_t'(tenant);
    ctx.cfg.suite = SUITE_GCM256;
    ctx.cfg.spi = 32'h1000 + 32'(sa);
    for (int k = 0; k < 15; k++) ctx.round_keys[k] = key_of(sa, generation) ^ {120'd0, 8'(k)};
    return ctx;
  endfunction

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 64'(WatchdogCycles)) begin
      $display("TEST FAILED: watchdog expired at cycle %0d", cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Tests

  task automatic test_merge_and_order();
    int sa;
    sa = 5;
    put_record(sa, 1);
    set_tenant(1, 4, 64);
    $display("sending 40 packets to one cold SA");
    for (int i = 0; i < 40; i++) send(1, sa);
    wait_quiet(20000);
    if (read_count[sa] != 1)
      fail($sformatf("SA %0d read %0d times, expected once", sa, read_count[sa]));
    $display("sending bursts to 20 SAs of four tenants");
    for (int s = 100; s < 120; s++) put_record(s, s % 4);
    for (int t = 0; t < 4; t++) set_tenant(t, 3, 200);
    for (int i = 0; i < 600; i++) begin
      int s;
      s = 100 + $urandom_range(19, 0);
      send(s % 4, s);
    end
    wait_quiet(100000);
    for (int s = 100; s < 120; s++) begin
      if (read_count.exists(s) && read_count[s] > 1)
        fail($sformatf("SA %0d read %0d times", s, read_count[s]));
    end
  endtask

  // Many SAs on few sets force evictions with write-back
  task automatic test_writeback();
    for (int t = 0; t < 8; t++) set_tenant(t, 4, 1000);
    for (int k = 0; k < 40; k++) put_record(3 + 128 * k, k % 8);
    for (int round = 0; round < 6; round++) begin
      $display("round %0d of 120 packets over 40 SAs of one set", round);
      for (int i = 0; i < 120; i++) begin
        int k;
        k = $urandom_range(39, 0);
        send(k % 8, 3 + 128 * k);
      end
      wait_quiet(200000);
    end
  endtask

  task automatic test_wrong_epoch();
    set_tenant(2, 4, 100);
    put_record(9, 2, Epoch + 1);
    put_record(10, 2, Epoch, 1'b0);
    put_record(11, 3, Epoch);
    expect_valid[11] = 1'b0;
    put_record(12, 2, Epoch);
    $display("filling records of another epoch, invalid, of another tenant and valid");
    for (int i = 0; i < 5; i++) begin
      send(2, 9);
      send(2, 10);
      send(2, 11);
      send(2, 12);
    end
    wait_quiet(50000);
  endtask

  task automatic test_unusable_record();
    int bad_sa[4] = '{40, 41, 42, 43};
    int count [int];
    set_tenant(2, 4, 100);
    set_tenant(3, 4, 100);
    set_way_limit = (CACHE_WAY_W + 1)'(1);
    put_record(40, 2, Epoch, 1'b0);
    put_record(41, 2, Epoch + 1);
    put_record(42, 3, Epoch);
    expect_valid[42] = 1'b0;
    put_record(43, 2, Epoch);
    host[43][8*2+3]  = 1'b1;
    expect_valid[43] = 1'b0;
    foreach (bad_sa[i]) put_record(bad_sa[i] + 128, 2);

    $display("fill lines from an invalid, an old-epoch, a foreign and a deleted record");
    foreach (bad_sa[i]) send(2, bad_sa[i]);
    wait_quiet(20000);
    foreach (bad_sa[i]) begin
      if (last_slot[bad_sa[i]] >= CACHE_LINES) fail($sformatf("SA %0d not in a way", bad_sa[i]));
    end

    $display("hits on those lines, held in the queue");
    hold_tenant[2] = 1'b1;
    foreach (bad_sa[i]) for (int k = 0; k < 3; k++) send(2, bad_sa[i]);
    repeat (2000) @(posedge clk);
    foreach (queue[2][j]) begin
      int sa;
      drop_reason_e want;
      sa = int'(queue[2][j].pkt.sa);
      want = record_drop(sa, 2);
      count[sa] = count.exists(sa) ? count[sa] + 1 : 1;
      if (queue[2][j].action != ACTION_DROP || queue[2][j].drop_reason != want) begin
        fail($sformatf(
             "SA %0d hit gives action %s reason %s, expected drop under %s",
             sa,
             queue[2][j].action.name(),
             queue[2][j].drop_reason.name(),
             want.name()
             ));
      end
    end
    foreach (bad_sa[i]) begin
      if (!count.exists(bad_sa[i]) || count[bad_sa[i]] != 3)
        fail($sformatf("SA %0d hits not all queued", bad_sa[i]));
      if (read_count[bad_sa[i]] != 1) fail($sformatf("SA %0d filled again", bad_sa[i]));
    end

    // At a set limit of one the tenant's next miss in each set must replace its unusable line. A
    // usable record of another tenant left a line of that tenant, which stays.
    $display("misses in the same sets while the drops are still queued");
    foreach (bad_sa[i]) send(2, bad_sa[i] + 128);
    repeat (8000) @(posedge clk);
    foreach (bad_sa[i]) begin
      int found;
      logic own_line;
      found = 0;
      own_line = line_tenant(bad_sa[i], 2) == 2;
      foreach (queue[2][j]) begin
        if (int'(queue[2][j].pkt.sa) == bad_sa[i] + 128) begin
          found = 1;
          if (!own_line && int'(queue[2][j].slot) == last_slot[bad_sa[i]]) begin
            fail($sformatf("SA %0d took slot %0d of SA %0d, a line of tenant %0d",
                           bad_sa[i] + 128, queue[2][j].slot, bad_sa[i],
                           line_tenant(bad_sa[i], 2)));
          end else if (own_line && int'(queue[2][j].slot) != last_slot[bad_sa[i]]) begin
            fail($sformatf(
                 "SA %0d took slot %0d, not the unpinned slot %0d of SA %0d",
                 bad_sa[i] + 128,
                 queue[2][j].slot,
                 last_slot[bad_sa[i]],
                 bad_sa[i]
                 ));
          end
        end
      end
      if (!found) fail($sformatf("SA %0d miss not filled", bad_sa[i] + 128));
    end

    hold_tenant[2] = 1'b0;
    wait_quiet(50000);
    foreach (bad_sa[i]) begin
      if (write_count.exists(bad_sa[i]))
        fail($sformatf("line of unusable SA %0d was written back", bad_sa[i]));
    end
  endtask

  // Packets parked on an unusable fill are dropped without pins, so their lines can go at once
  task automatic test_unusable_parked();
    int bad_sa [4] = '{40, 41, 42, 43};
    int slot_of[int];
    set_tenant(2, 4, 100);
    set_tenant(3, 4, 100);
    set_way_limit = (CACHE_WAY_W + 1)'(1);
    put_record(40, 2, Epoch, 1'b0);
    put_record(41, 2, Epoch + 1);
    put_record(42, 3, Epoch);
    expect_valid[42] = 1'b0;
    put_record(43, 2, Epoch);
    host[43][8*2+3]  = 1'b1;
    expect_valid[43] = 1'b0;
    foreach (bad_sa[i]) begin
      put_record(bad_sa[i] + 128, 2);
      put_record(bad_sa[i] + 256, 2, Epoch, 1'b0);
    end

    $display("park three packets on each fill of an unusable record, held in the queue");
    hold_tenant[2] = 1'b1;
    foreach (bad_sa[i]) for (int k = 0; k < 3; k++) send(2, bad_sa[i]);
    repeat (8000) @(posedge clk);
    foreach (queue[2][j]) begin
      int sa;
      drop_reason_e want;
      sa = int'(queue[2][j].pkt.sa);
      want = record_drop(sa, 2);
      slot_of[sa] = int'(queue[2][j].slot);
      if (queue[2][j].action != ACTION_DROP || queue[2][j].drop_reason != want) begin
        fail($sformatf(
             "parked packet of SA %0d moved as %s under %s, expected a drop under %s",
             sa,
             queue[2][j].action.name(),
             queue[2][j].drop_reason.name(),
             want.name()
             ));
      end
    end
    if (queue[2].size() != 12) fail($sformatf("%0d of 12 parked packets queued", queue[2].size()));
    if (dropped_splices != 4) fail($sformatf("%0d of 4 splices marked as drops", dropped_splices));

    // At a set limit of one the tenant's next miss in each set must replace the unpinned line,
    // unless a usable record of another tenant made the line that tenant's
    $display("misses in the same sets while the drops are still queued");
    foreach (bad_sa[i]) send(2, bad_sa[i] + 128);
    repeat (8000) @(posedge clk);
    foreach (queue[2][j]) begin
      int sa;
      sa = int'(queue[2][j].pkt.sa);
      if (sa >= 128 && slot_of.exists(sa - 128) && line_tenant(sa - 128, 2) != 2) begin
        if (int'(queue[2][j].slot) == slot_of[sa-128])
          fail($sformatf("SA %0d took slot %0d of SA %0d, a line of tenant %0d", sa,
                         queue[2][j].slot, sa - 128, line_tenant(sa - 128, 2)));
      end else if (sa >= 128 && slot_of.exists(sa - 128) &&
                   int'(queue[2][j].slot) != slot_of[sa-128]) begin
        fail($sformatf(
             "SA %0d took slot %0d, not the unpinned slot %0d of SA %0d",
             sa,
             queue[2][j].slot,
             slot_of[sa-128],
             sa - 128
             ));
      end
    end

    // The held valid lines leave the next misses only overflow lines, which must come back
    $display("unusable fills of overflow lines, each SA twice");
    foreach (bad_sa[i]) send(2, bad_sa[i] + 256);
    repeat (8000) @(posedge clk);
    foreach (bad_sa[i]) send(2, bad_sa[i] + 256);
    repeat (8000) @(posedge clk);
    foreach (queue[2][j]) begin
      if (int'(queue[2][j].pkt.sa) >= 256 && queue[2][j].slot < SLOT_W'(CACHE_LINES)) begin
        fail($sformatf("SA %0d not in an overflow line", queue[2][j].pkt.sa));
      end
    end
    foreach (bad_sa[i]) begin
      if (read_count[bad_sa[i]+256] != 2) begin
        fail($sformatf(
             "SA %0d filled %0d times, so its overflow line was kept",
             bad_sa[i] + 256,
             read_count[bad_sa[i]+256]
             ));
      end
    end

    hold_tenant[2] = 1'b0;
    wait_quiet(50000);
    foreach (bad_sa[i]) begin
      if (write_count.exists(bad_sa[i]))
        fail($sformatf("line of unusable SA %0d was written back", bad_sa[i]));
    end
  endtask

  task automatic test_pinned_set_add();
    cmd_status_e status;
    slot_t slot;
    for (int t = 0; t < 10; t++) set_tenant(t, 4, 100);
    set_way_limit = 4'd8;
    for (int t = 0; t < 8; t++) put_record(7 + 128 * t, t);
    put_record(7 + 128 * 8, 8);
    hold_tenant = '1;
    $display("eight tenants pin all ways of set 7");
    for (int t = 0; t < 8; t++) begin
      for (int i = 0; i < 3; i++) send(t, 7 + 128 * t);
    end
    repeat (6000) @(posedge clk);
    $display("ninth tenant misses in the pinned set");
    send(8, 7 + 128 * 8);
    repeat (6000) @(posedge clk);
    if (queue[8].size() != 1 || queue[8][0].slot < SLOT_W'(CACHE_LINES)) begin
      fail("ninth tenant's miss did not land on an overflow line");
    end
    $display("SA_ADD into the pinned set");
    command(CACHE_OP_LOCK, 9, 7 + 128 * 9, '0, status, slot);
    if (status != STATUS_NO_SA) fail("lock of a new SA did not report no SA");
    if (slot < SLOT_W'(CACHE_LINES)) fail("lock did not take an overflow line");
    command(CACHE_OP_INSTALL, 9, 7 + 128 * 9, new_context(7 + 128 * 9, 9, 1), status, slot);
    command(CACHE_OP_UNLOCK, 9, 7 + 128 * 9, '0, status, slot);

    // An installed SA starts at sequence number one with empty counters
    expect_record[7+128*9] = record_of_context(new_context(7 + 128 * 9, 9, 1), 64'd1);
    expect_key[7+128*9] = key_of(7 + 128 * 9, 1);
    expect_valid[7+128*9] = 1'b1;
    $display("tenant 9 sends on its new SA, then every set drains");
    for (int i = 0; i < 4; i++) send(9, 7 + 128 * 9);
    hold_tenant = '0;
    wait_quiet(50000);
    if (!write_count.exists(7 + 128 * 9))
      fail("the overflow line of the new SA was not written back");
    if (!write_count.exists(7 + 128 * 8))
      fail("the ninth tenant's overflow line was not written back");
  endtask

  task automatic test_update_drain();
    cmd_status_e status;
    slot_t slot;
    int sa;
    sa = 21;
    set_tenant(3, 4, 100);
    put_record(sa, 3);
    hold_tenant = '1;
    $display("queue old-version packets, then update the SA");
    for (int i = 0; i < 6; i++) send(3, sa);
    repeat (5000) @(posedge clk);
    command(CACHE_OP_LOCK, 3, sa, '0, status, slot);
    if (status != STATUS_OK) fail("lock of a valid SA failed");
    command(CACHE_OP_UPDATE, 3, sa, new_context(sa, 3, 1), status, slot);
    command(CACHE_OP_UNLOCK, 3, sa, '0, status, slot);
    fork
      begin
        command(CACHE_OP_DRAIN, 3, sa, '0, status, slot);
        if (seen_total != sent_total || unpins.size() != 0)
          fail("drain finished with old packets inside");
      end
      begin
        repeat (200) @(posedge clk);
        $display("releasing the old-version packets");
        hold_tenant = '0;
      end
    join
    $display("new packets use the new key");
    expect_key[sa] = key_of(sa, 1);
    for (int i = 0; i < 6; i++) send(3, sa);
    wait_quiet(20000);
  endtask

  task automatic test_occupancy_cap();
    set_way_limit = 4'd8;
    set_tenant(4, 4, 2);
    set_tenant(5, 4, 100);
    for (int k = 0; k < 4; k++) put_record(30 + 128 * k, 4);
    for (int k = 4; k < 6; k++) put_record(30 + 128 * k, 5);
    $display("tenant 4 at its cap of two misses on four SAs of one set");
    for (int k = 0; k < 4; k++) begin
      send(4, 30 + 128 * k);
      wait_quiet(20000);
      if (k >= 2 && last_slot[30+128*k] != last_slot[30+128*(k-2)]) begin
        fail($sformatf(
             "tenant 4 took slot %0d instead of its own oldest %0d",
             last_slot[30+128*k],
             last_slot[30+128*(k-2)]
             ));
      end
    end
    $display("tenant 5 still gets invalid ways and hits them");
    for (int k = 4; k < 6; k++) begin
      send(5, 30 + 128 * k);
      wait_quiet(20000);
      if (last_slot[30+128*k] >= CACHE_LINES) fail("tenant 5 was sent to an overflow line");
    end
    for (int k = 4; k < 6; k++) send(5, 30 + 128 * k);
    wait_quiet(20000);
    if (read_count[30+128*4] != 1 || read_count[30+128*5] != 1)
      fail("tenant 5 missed its own lines");
  endtask

  // Resident SAs of the way-limit set, in order of use
  typedef struct {
    int sa;
    int tenant;
    int slot;
    longint used;
  } way_model_t;
  typedef enum {
    EXPECT_HIT,
    EXPECT_INVALID,
    EXPECT_OWN_LRU,
    EXPECT_OVERFLOW
  } victim_kind_e;
  way_model_t set_model[$];
  longint model_clock;

  function automatic int model_find(input int sa);
    foreach (set_model[i]) if (set_model[i].sa == sa) return i;
    return -1;
  endfunction

  // Predict a miss from the rule alone. Lines never turn cold here, so the
  // other tenant's cold way is never a candidate.
  function automatic victim_kind_e model_predict(input int tenant, input int sa, input int limit,
                                                 input logic own_pinned, output int lru_index);
    int own;
    longint oldest_use;
    lru_index = -1;
    if (model_find(sa) >= 0) return EXPECT_HIT;
    own = 0;
    oldest_use = -1;
    foreach (set_model[i]) begin
      if (set_model[i].tenant == tenant) begin
        own++;
        if (oldest_use < 0 || set_model[i].used < oldest_use) begin
          oldest_use = set_model[i].used;
          lru_index  = i;
        end
      end
    end
    if (set_model.size() < CACHE_WAYS && own < limit) return EXPECT_INVALID;
    if (lru_index >= 0 && !own_pinned) return EXPECT_OWN_LRU;
    return EXPECT_OVERFLOW;
  endfunction

  // Send one packet, wait for it, and check the slot it was given against the model
  task automatic way_limit_step(input int tenant, input int sa, input int limit);
    victim_kind_e want;
    int lru_index;
    int reads_before;
    int slot;
    way_model_t line;
    want = model_predict(tenant, sa, limit, 1'b0, lru_index);
    reads_before = read_count.exists(sa) ? read_count[sa] : 0;
    send(tenant, sa);
    wait_quiet(20000);
    slot = last_slot[sa];
    $display("tenant %0d SA %0d expects %s, got slot %0d", tenant, sa, want.name(), slot);
    if (read_count[sa] != reads_before + (want == EXPECT_HIT ? 0 : 1))
      fail($sformatf(
           "SA %0d filled %0d times, expected %0d",
           sa,
           read_count[sa] - reads_before,
           want == EXPECT_HIT ? 0 : 1
           ));
    if (slot >= CACHE_LINES || slot / CACHE_WAYS != sa % CACHE_SETS)
      fail($sformatf("SA %0d got slot %0d outside its set", sa, slot));
    case (want)
      EXPECT_HIT: begin
        if (slot != set_model[model_find(sa)].slot)
          fail($sformatf("SA %0d hit moved from slot %0d", sa, set_model[model_find(sa)].slot));
        set_model[model_find(sa)].used = model_clock++;
        return;
      end
      EXPECT_INVALID: begin
        foreach (set_model[i])
        if (set_model[i].slot == slot)
          fail($sformatf(
               "SA %0d replaced SA %0d instead of taking an invalid way", sa, set_model[i].sa));
      end
      EXPECT_OWN_LRU: begin
        if (slot != set_model[lru_index].slot)
          fail($sformatf(
               "SA %0d took slot %0d instead of its own LRU slot %0d of SA %0d",
               sa,
               slot,
               set_model[lru_index].slot,
               set_model[lru_index].sa
               ));
        set_model.delete(lru_index);
      end
      default: fail("model expected no overflow line here");
    endcase
    line.sa = sa;
    line.tenant = tenant;
    line.slot = slot;
    line.used = model_clock++;
    set_model.push_back(line);
  endtask

  task automatic test_set_way_limit();
    localparam int Limit = 3;
    localparam int TenantA = 6;
    localparam int TenantB = 7;
    localparam int Set = 40;
    victim_kind_e want;
    int lru_index;
    int waited;
    pkt_desc_t held;
    cold_time = '1;
    set_way_limit = (CACHE_WAY_W + 1)'(Limit);
    set_tenant(TenantA, 4, 100);
    set_tenant(TenantB, 4, 100);
    for (int k = 0; k < 8; k++) put_record(Set + CACHE_SETS * k, k < 5 ? TenantA : TenantB);
    model_clock = 0;

    $display("tenant %0d takes two invalid ways of set %0d", TenantB, Set);
    way_limit_step(TenantB, Set + CACHE_SETS * 5, Limit);
    way_limit_step(TenantB, Set + CACHE_SETS * 6, Limit);

    $display("tenant %0d fills to the set limit of %0d", TenantA, Limit);
    for (int k = 0; k < 3; k++) way_limit_step(TenantA, Set + CACHE_SETS * k, Limit);

    $display("tenant %0d at its limit replaces its own LRU way with invalid ways left", TenantA);
    way_limit_step(TenantA, Set + CACHE_SETS * 3, Limit);
    way_limit_step(TenantA, Set + CACHE_SETS * 1, Limit);
    way_limit_step(TenantA, Set + CACHE_SETS * 0, Limit);

    $display("tenant %0d below its limit still takes an invalid way", TenantB);
    way_limit_step(TenantB, Set + CACHE_SETS * 7, Limit);
    way_limit_step(TenantB, Set + CACHE_SETS * 6, Limit);
    way_limit_step(TenantB, Set + CACHE_SETS * 5, Limit);
    if (set_model.size() != 2 * Limit) fail("set model does not hold both tenants at the limit");

    // Pin every own way of tenant A by holding its hits in the queue
    $display("tenant %0d with every own way pinned falls back to an overflow line", TenantA);
    hold_tenant[TenantA] = 1'b1;
    foreach (set_model[i]) if (set_model[i].tenant == TenantA) send(TenantA, set_model[i].sa);
    want = model_predict(TenantA, Set + CACHE_SETS * 4, Limit, 1'b1, lru_index);
    if (want != EXPECT_OVERFLOW) fail($sformatf("model expected %s", want.name()));
    send(TenantA, Set + CACHE_SETS * 4);
    waited = 0;
    while (queue[TenantA].size() != Limit + 1 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (queue[TenantA].size() != Limit + 1) begin
      fail("held packets of the pinned tenant did not all reach its queue");
    end else begin
      held = queue[TenantA][Limit];
      $display("miss of SA %0d got slot %0d", held.pkt.sa, held.slot);
      if (int'(held.pkt.sa) != Set + CACHE_SETS * 4 || held.slot < SLOT_W'(CACHE_LINES))
        fail("miss at the set limit with pinned own ways did not take an overflow line");
    end
    hold_tenant[TenantA] = 1'b0;
    wait_quiet(50000);
  endtask

  task automatic test_reset_mid_traffic();
    cmd_status_e status;
    slot_t slot;
    int outstanding;
    for (int t = 0; t < 4; t++) set_tenant(t, 4, 100);
    for (int k = 0; k < 24; k++) put_record(5 + 128 * k, k % 4);
    $display("six SAs of each of four tenants in one set");
    for (int i = 0; i < 300; i++) begin
      int k;
      k = $urandom_range(23, 0);
      send(k % 4, 5 + 128 * k);
    end
    repeat ($urandom_range(3000, 1500)) @(posedge clk);

    // Wait for a read at the memory, because misses can sit in their registers behind write-backs
    // of their SAs with no read issued
    for (int waited = 0; waited < 4000 && reads.size() + streams.size() == 0; waited++) begin
      @(posedge clk);
    end
    outstanding = reads.size() + streams.size();
    $display("reset with %0d fills and %0d write-backs outstanding", outstanding, writes.size());
    if (outstanding == 0) fail("no fill was outstanding at the reset");
    rst_n <= 1'b0;
    @(posedge clk);

    // Move the models to the new epoch only once reset is seen, as the driver writes CTX_EPOCH
    // after reset. Doing it on the last live edge races the checks of that edge, which then judge
    // a splice or dispatch made under the old epoch against the new state.
    send_q.delete();
    ctx_epoch = Epoch + 1;
    for (int k = 0; k < 24; k++) expect_valid[5+128*k] = 1'b0;
    next_seen.delete();
    next_sent.delete();
    sent_total = 0;
    seen_total = 0;
    repeat (2) @(posedge clk);

    // A bypass packet waits at the lookup port and must be taken only once reset has ended
    send(0, 5, ACTION_BYPASS);
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    if (send_q.size() != 0) fail("lookup not taken in the first cycle after reset");

    $display("add four SAs again under the new epoch");
    for (int t = 0; t < 4; t++) set_tenant(t, 4, 100);
    for (int k = 0; k < 4; k++) begin
      crypto_ctx_t ctx;
      ctx = new_context(5 + 128 * k, k % 4, 2);
      ctx.cfg.epoch = Epoch + 1;

      // Make every other SA ChaCha20-Poly1305, whose key fills only round keys 0 and 1
      if (k % 2 == 1) begin
        ctx.cfg.suite = SUITE_CHACHA;
        for (int r = 2; r < AES_ROUND_KEYS; r++) ctx.round_keys[r] = '0;
      end
      command(CACHE_OP_LOCK, k % 4, 5 + 128 * k, '0, status, slot);
      if (status != STATUS_NO_SA) fail("lock after reset found a valid SA");
      command(CACHE_OP_INSTALL, k % 4, 5 + 128 * k, ctx, status, slot);
      command(CACHE_OP_UNLOCK, k % 4, 5 + 128 * k, '0, status, slot);
      expect_record[5+128*k] = record_of_context(ctx, 64'd1);
      expect_key[5+128*k] = key_of(5 + 128 * k, 2);
      expect_valid[5+128*k] = 1'b1;
    end
    $display("traffic to added and stale SAs");
    for (int i = 0; i < 300; i++) begin
      int k;
      k = $urandom_range(23, 0);
      send(k % 4, 5 + 128 * k);
    end
    wait_quiet(200000);
  endtask

  // A clean line is hit and then written over by a miss in the same set on the next cycle, so the
  // row written must carry the hit's dirty bit
  task automatic test_same_set_back_to_back();
    localparam int Set = 77;
    cmd_status_e status;
    slot_t slot;
    int clean_sa;
    clean_sa = Set;
    set_way_limit = 4'd8;
    for (int t = 0; t < 4; t++) set_tenant(t, 6, 200);
    for (int k = 0; k < 8; k++) put_record(Set + CACHE_SETS * k, k % 4);

    $display("lock and unlock SA %0d, which fills its line clean", clean_sa);
    command(CACHE_OP_LOCK, 0, clean_sa, '0, status, slot);
    if (status != STATUS_OK) fail("lock of a stored SA failed");
    command(CACHE_OP_UNLOCK, 0, clean_sa, '0, status, slot);

    for (int round = 0; round < 4; round++) begin
      $display("round %0d: hits and misses of set %0d on consecutive cycles", round, Set);
      for (int i = 0; i < 40; i++) begin
        int k;
        k = (i % 2 == 0) ? 0 : $urandom_range(7, 1);
        send(k % 4, Set + CACHE_SETS * k);
      end
      wait_quiet(50000);

      $display("flush the four tenants, so every dirty line of the set is written back");
      for (int t = 0; t < 4; t++) command(CACHE_OP_FLUSH, t, 0, '0, status, slot);
      wait_quiet(50000);
      if (!write_count.exists(clean_sa) || write_count[clean_sa] != round + 1) begin
        fail($sformatf(
             "SA %0d written back %0d times after %0d flushes",
             clean_sa,
             write_count.exists(
                 clean_sa
             ) ? write_count[clean_sa] : 0,
             round + 1
             ));
      end
    end
  endtask

  // Misses to different SAs keep their fills in flight together, and write-backs overlap too.
  // The spacing of completions shows the part that each record takes alone.
  task automatic test_miss_overlap();
    localparam int Misses = 28;
    localparam int WriteBacks = 8;
    localparam int Latency = 400;
    int most_fills;
    int most_writes;
    int waited;
    longint first_fill;
    longint last_fill;
    longint first_write;
    longint last_write;
    int fills_seen;
    int writes_seen;
    latency_min = Latency;
    latency_max = Latency;
    write_latency_min = Latency;
    write_latency_max = Latency;
    for (int t = 0; t < 4; t++) set_tenant(t, Misses / 4, 200);
    for (int k = 0; k < Misses; k++) put_record(300 + k, k % 4);

    $display("one packet to each of %0d SAs, memory latency %0d cycles", Misses, Latency);
    for (int k = 0; k < Misses; k++) send(k % 4, 300 + k);
    most_fills = 0;
    fills_seen = 0;
    first_fill = 0;
    last_fill = 0;
    waited = 0;
    while (seen_total != sent_total && waited < 20000) begin
      @(posedge clk);
      waited++;
      if (reads.size() + streams.size() > most_fills) most_fills = reads.size() + streams.size();
      if (list_op.valid && list_op.ready && list_op.op == LIST_OP_SPLICE_MSHR) begin
        if (fills_seen == 0) first_fill = cycle;
        last_fill = cycle;
        fills_seen++;
      end
    end
    $display("%0d fills in flight at most, %0d completions from cycle %0d to %0d", most_fills,
             fills_seen, first_fill, last_fill);
    if (most_fills != Misses)
      fail($sformatf("only %0d of %0d fills were in flight together", most_fills, Misses));
    if (fills_seen > 1) begin
      $display("fill completions every %0d cycles on average",
               (last_fill - first_fill) / (fills_seen - 1));
    end
    wait_quiet(20000);

    // At a set limit of one every miss must replace the tenant's own dirty line of that set
    $display("%0d misses that each evict a dirty line", Misses);
    set_way_limit = (CACHE_WAY_W + 1)'(1);
    most_writes = 0;
    writes_seen = 0;
    first_write = 0;
    last_write = 0;
    for (int k = 0; k < Misses; k++) begin
      put_record(300 + CACHE_SETS + k, k % 4);
      send(k % 4, 300 + CACHE_SETS + k);
    end
    waited = 0;
    while (writes_seen < Misses && waited < 40000) begin
      @(posedge clk);
      waited++;
      if (writes.size() > most_writes) most_writes = writes.size();
      if (wb_mem.data_valid && wb_mem.data_ready && wb_mem.data_last) begin
        if (writes_seen == 0) first_write = cycle;
        if (writes_seen == WriteBacks - 1) last_write = cycle;
        writes_seen++;
      end
    end
    wait_quiet(20000);
    $display("%0d write-backs waited for memory at most, %0d bursts", most_writes, writes_seen);
    if (writes_seen != Misses) begin
      fail($sformatf("%0d of %0d lines written back", writes_seen, Misses));
    end
    if (most_writes < WriteBacks - 1) fail("write-backs did not overlap their memory latency");
    $display("the first %0d bursts came every %0d cycles", WriteBacks,
             (last_write - first_write) / (WriteBacks - 1));
  endtask

  // A command locks an SA whose line is an overflow line, while an earlier command left its slot
  // register pointing elsewhere
  task automatic test_lock_overflow_line();
    localparam int Set = 9;
    cmd_status_e status;
    slot_t slot;
    slot_t overflow_slot;
    int sa;
    sa = Set + CACHE_SETS * 8;
    for (int t = 0; t < 10; t++) set_tenant(t, 4, 100);
    set_way_limit = 4'd8;
    for (int t = 0; t < 9; t++) put_record(Set + CACHE_SETS * t, t);
    put_record(Set + CACHE_SETS * 9, 9);

    $display("lock and unlock SA %0d so the command slot points at a line of set %0d",
             Set + CACHE_SETS * 9, Set);
    command(CACHE_OP_LOCK, 9, Set + CACHE_SETS * 9, '0, status, slot);
    command(CACHE_OP_UNLOCK, 9, Set + CACHE_SETS * 9, '0, status, slot);
    hold_tenant = '1;
    $display("eight tenants pin the other ways of set %0d", Set);
    for (int t = 0; t < 8; t++) begin
      for (int i = 0; i < 2; i++) send(t, Set + CACHE_SETS * t);
    end
    repeat (6000) @(posedge clk);
    $display("tenant 8 misses into an overflow line and stays pinned there");
    send(8, sa);
    repeat (6000) @(posedge clk);
    if (queue[8].size() != 1 || queue[8][0].slot < SLOT_W'(CACHE_LINES)) begin
      fail("tenant 8's miss did not land on an overflow line");
      overflow_slot = '0;
    end else begin
      overflow_slot = queue[8][0].slot;
    end

    $display("lock SA %0d in overflow slot %0d", sa, overflow_slot);
    command(CACHE_OP_LOCK, 8, sa, '0, status, slot);
    if (status != STATUS_OK) fail($sformatf("lock of a cached SA gives %s", status.name()));
    if (slot != overflow_slot) fail($sformatf("lock granted slot %0d", slot));
    command(CACHE_OP_UNLOCK, 8, sa, '0, status, slot);

    $display("more packets on SA %0d must hit its overflow line", sa);
    for (int i = 0; i < 3; i++) send(8, sa);
    hold_tenant = '0;
    wait_quiet(50000);
    if (read_count[sa] != 1) fail($sformatf("SA %0d filled %0d times", sa, read_count[sa]));
    if (last_slot[sa] != int'(overflow_slot)) begin
      fail($sformatf("SA %0d moved to slot %0d", sa, last_slot[sa]));
    end
  endtask

  // Dirty misses of four tenants wait for write-back entries under a long write latency, while a
  // fifth tenant misses into invalid ways and four more hit their lines
  task automatic test_miss_storm();
    localparam int Missers = 4;
    localparam int MissSas = 48;
    localparam int HitSas = 4;
    localparam int CleanTenant = 8;
    localparam int StormCycles = 24000;
    localparam int HitWaitBound = 64;
    int miss_packets;
    int clean_sent;
    int served_total;
    write_latency_min = 4000;
    write_latency_max = 5000;
    latency_min = 200;
    latency_max = 600;
    set_way_limit = 4'd8;
    for (int t = 0; t < Missers; t++) set_tenant(t, 6, 12);
    for (int t = 4; t < 8; t++) set_tenant(t, 4, 100);
    set_tenant(CleanTenant, 4, 400);
    for (int t = 0; t < Missers; t++) begin
      for (int k = 0; k < MissSas; k++) put_record(1000 + MissSas * t + k, t);
    end
    for (int t = 4; t < 8; t++) begin
      for (int k = 0; k < HitSas; k++) put_record(3000 + HitSas * t + k, t);
    end
    for (int k = 0; k < 200; k++) put_record(5000 + k, CleanTenant);

    $display("warm the lines of the hitting tenants");
    for (int t = 4; t < 8; t++) begin
      for (int k = 0; k < HitSas; k++) send(t, 3000 + HitSas * t + k);
    end
    wait_quiet(20000);
    foreach (queue_wait_max[t]) begin
      queue_wait_max[t] = 0;
      queue_wait_sum[t] = 0;
      queue_wait_count[t] = 0;
      pending_parks[t] = 0;
      fills_served[t] = 0;
      parks_below_cap[t] = 0;
      mshr_lists_max[t] = 0;
    end

    $display("storm of %0d cycles, write latency %0d to %0d", StormCycles, write_latency_min,
             write_latency_max);
    miss_packets = 0;
    clean_sent   = 0;
    for (int c = 0; c < StormCycles; c += 2) begin
      int t;
      t = 4 + (c / 2) % 4;
      send(t, 3000 + HitSas * t + $urandom_range(HitSas - 1, 0));
      if (c % 32 == 0) begin
        t = (c / 32) % Missers;
        send(t, 1000 + MissSas * t + $urandom_range(MissSas - 1, 0));
        miss_packets++;
      end
      if (c % 200 == 0 && clean_sent < 100) begin
        send(CleanTenant, 5000 + clean_sent);
        clean_sent++;
      end
      @(posedge clk);
      @(posedge clk);
    end
    served_total = 0;
    for (int t = 0; t < Missers; t++) served_total += fills_served[t];
    $display("during the storm: %0d fills served to the missing tenants, parks %0d %0d %0d %0d",
             served_total, pending_parks[0], pending_parks[1], pending_parks[2], pending_parks[3]);
    for (int t = 0; t < Missers; t++) begin
      if (pending_parks[t] == 0) fail($sformatf("tenant %0d never waited for an entry", t));
      if (fills_served[t] * Missers * 4 < served_total)
        fail($sformatf("tenant %0d got %0d of %0d fills", t, fills_served[t], served_total));
    end
    for (int t = 4; t < 8; t++) begin
      $display("tenant %0d: %0d hits, mean wait %0d, longest %0d cycles", t, queue_wait_count[t],
               queue_wait_count[t] != 0 ? queue_wait_sum[t] / queue_wait_count[t] : 0,
               queue_wait_max[t]);
      if (queue_wait_max[t] > HitWaitBound)
        fail($sformatf("tenant %0d hit waited %0d cycles", t, queue_wait_max[t]));
    end

    // Check that clean misses park only at their own tenant's MSHR cap. Its MSHRs are held until
    // the record path finishes each fill, behind the storm tenants' fills, so a miss every 200
    // cycles can still meet a cap of four.
    $display("tenant %0d: %0d parks, at most %0d MSHR lists", CleanTenant,
             pending_parks[CleanTenant], mshr_lists_max[CleanTenant]);
    if (parks_below_cap[CleanTenant] != 0)
      fail($sformatf("clean misses of tenant %0d parked %0d times below its MSHR cap",
                     CleanTenant, parks_below_cap[CleanTenant]));
    if (mshr_lists_max[CleanTenant] > mshr_cap_of[CleanTenant])
      fail($sformatf("tenant %0d held %0d MSHR lists", CleanTenant,
                     mshr_lists_max[CleanTenant]));
    if (fills_served[CleanTenant] == 0) fail("no clean miss was served");

    $display("drain the parked misses");
    wait_quiet(300000);
    if (sent_at.num() != 0) begin
      $display("%0d packets went through MSHR lists", sent_at.num());
    end
  endtask

  // Check the held queue of a tenant: the number of packets and each one's outcome
  task automatic check_held_queue(input int tenant, input int number, input logic drop);
    if (queue[tenant].size() != number)
      fail($sformatf("%0d of %0d packets queued", queue[tenant].size(), number));
    foreach (queue[tenant][j]) begin
      if (drop ? queue[tenant][j].action != ACTION_DROP ||
          queue[tenant][j].drop_reason != DROP_SA_INVALID :
          queue[tenant][j].action != ACTION_APPLY)
        fail($sformatf(
             "packet of SA %0d queued as %s under %s",
             queue[tenant][j].pkt.sa,
             queue[tenant][j].action.name(),
             queue[tenant][j].drop_reason.name()
             ));
    end
  endtask

  // Check the held queue of a tenant after a failed fill: every packet dropped, one event
  task automatic check_failed_fill(input int tenant, input int sa, input int number);
    check_held_queue(tenant, number, 1'b1);
    expect_events(MEM_ACCESS_FILL, sa, tenant, 1);
    if (record_fills.exists(sa)) fail("failed fill wrote the sequence and statistics fields");
  endtask

  // A failed fill installs nothing and drops its packets, and the next packet fills again
  task automatic test_fill_error();
    localparam int Sa = 50;
    set_tenant(2, 4, 100);
    put_record(Sa, 2);
    fill_errors[Sa] = 1;
    hold_tenant[2]  = 1'b1;
    $display("four packets wait on a fill of SA %0d that fails", Sa);
    for (int i = 0; i < 4; i++) send(2, Sa);
    repeat (6000) @(posedge clk);
    check_failed_fill(2, Sa, 4);
    hold_tenant[2] = 1'b0;
    wait_quiet(20000);

    $display("the next packets miss again and fill");
    for (int i = 0; i < 3; i++) send(2, Sa);
    wait_quiet(20000);
    if (read_count[Sa] != 2)
      fail($sformatf("SA %0d read %0d times, expected twice", Sa, read_count[Sa]));
    if (!record_fills.exists(Sa) || record_fills[Sa] != 1)
      fail("good fill did not write the per-slot fields once");
    if (write_count.exists(Sa)) fail("SA written back after a failed fill");
    expect_events(MEM_ACCESS_FILL, Sa, 2, 0);
  endtask

  // A command waiting on a failed fill gets MEM_ERROR and leaves no line behind
  task automatic test_fill_error_command();
    localparam int Sa = 60;
    localparam int LockSa = 60 + CACHE_SETS;
    cmd_status_e status;
    slot_t slot;
    set_tenant(3, 4, 100);
    set_tenant(4, 4, 100);
    put_record(Sa, 3);
    put_record(LockSa, 4);
    fill_errors[Sa] = 1;
    latency_min = 1200;
    latency_max = 1500;
    hold_tenant[3] = 1'b1;
    $display("packets miss on SA %0d and a command of tenant 4 joins the failing fill", Sa);
    for (int i = 0; i < 2; i++) send(3, Sa);
    repeat (50) @(posedge clk);
    fork
      command(CACHE_OP_LOCK, 4, Sa, '0, status, slot);
      begin
        repeat (100) @(posedge clk);
        for (int i = 0; i < 2; i++) send(3, Sa);
      end
    join
    if (status != STATUS_MEM_ERROR)
      fail($sformatf("lock after a failed fill gives %s", status.name()));
    $display("packets meet the locked line, then the command unlocks");
    for (int i = 0; i < 2; i++) send(3, Sa);
    repeat (300) @(posedge clk);
    command(CACHE_OP_UNLOCK, 4, Sa, '0, status, slot);
    repeat (500) @(posedge clk);
    check_failed_fill(3, Sa, 6);
    hold_tenant[3] = 1'b0;
    wait_quiet(20000);

    $display("a command that misses alone on a failing fill");
    fill_errors[LockSa] = 1;
    command(CACHE_OP_LOCK, 4, LockSa, '0, status, slot);
    if (status != STATUS_MEM_ERROR)
      fail($sformatf("lock of a failed fill gives %s", status.name()));
    command(CACHE_OP_UNLOCK, 4, LockSa, '0, status, slot);
    expect_events(MEM_ACCESS_FILL, LockSa, 4, 1);

    $display("both SAs fill again on their next packets");
    repeat (200) @(posedge clk);
    for (int i = 0; i < 3; i++) send(3, Sa);
    for (int i = 0; i < 2; i++) send(4, LockSa);
    wait_quiet(20000);
    if (read_count[Sa] != 2 || read_count[LockSa] != 2)
      fail($sformatf(
           "SAs read %0d and %0d times, expected twice each", read_count[Sa], read_count[LockSa]));
    if (write_count.exists(Sa) || write_count.exists(LockSa))
      fail("line of a failed fill written back");
  endtask

  // A failed write-back frees its line and raises an event, and a command's returns MEM_ERROR
  task automatic test_writeback_error();
    localparam int Set = 33;
    localparam int Sa = Set;
    localparam int Other = Set + CACHE_SETS;
    localparam int Deleted = Set + 2 * CACHE_SETS;
    cmd_status_e status;
    slot_t slot;
    set_tenant(1, 4, 100);
    set_way_limit = (CACHE_WAY_W + 1)'(1);
    put_record(Sa, 1);
    put_record(Other, 1);
    put_record(Deleted, 1);
    put_record(Set + 1, 1);

    $display("a miss in the same set evicts SA %0d, whose write-back fails", Sa);
    write_errors[Sa] = 1;
    for (int i = 0; i < 3; i++) send(1, Sa);
    wait_quiet(20000);
    for (int i = 0; i < 2; i++) send(1, Other);
    wait_quiet(20000);
    if (!write_count.exists(Sa) || write_count[Sa] != 1) fail("the victim was not written back");
    expect_events(MEM_ACCESS_WRITE_BACK, Sa, 1, 1);

    $display("SA %0d is blocked, so its next packets are dropped without a fill", Sa);
    hold_tenant[1] = 1'b1;
    for (int i = 0; i < 2; i++) send(1, Sa);
    repeat (300) @(posedge clk);
    check_held_queue(1, 2, is_blocked(Sa));
    hold_tenant[1] = 1'b0;
    wait_quiet(20000);
    if (read_count[Sa] != 1) fail($sformatf("SA %0d read %0d times", Sa, read_count[Sa]));

    $display("a flush whose write-back fails completes with MEM_ERROR");
    send(1, Set + 1);
    wait_quiet(20000);
    write_errors[Other] = 1;
    command(CACHE_OP_FLUSH, 1, 0, '0, status, slot);
    if (status != STATUS_MEM_ERROR) fail($sformatf("flush gives %s", status.name()));
    expect_events(MEM_ACCESS_WRITE_BACK, Other, 1, 1);
    if (write_count[Set+1] != 1) fail("the other line of the flush was not written back");

    $display("a flush with every write-back answered OKAY completes with OK");
    send(1, Set + 1);
    wait_quiet(20000);
    command(CACHE_OP_FLUSH, 1, 0, '0, status, slot);
    if (status != STATUS_OK) fail($sformatf("clean flush gives %s", status.name()));

    $display("a delete whose write-back fails drains with MEM_ERROR");
    send(1, Deleted);
    wait_quiet(20000);
    write_errors[Deleted] = 1;
    command(CACHE_OP_LOCK, 1, Deleted, '0, status, slot);
    if (status != STATUS_OK) fail($sformatf("lock gives %s", status.name()));
    command(CACHE_OP_DELETE, 1, Deleted, '0, status, slot);
    command(CACHE_OP_UNLOCK, 1, Deleted, '0, status, slot);
    expect_record[Deleted][8*0+:8] = 8'd0;
    expect_record[Deleted][8*2+3]  = 1'b1;
    command(CACHE_OP_DRAIN, 1, Deleted, '0, status, slot);
    if (status != STATUS_MEM_ERROR) fail($sformatf("drain of a delete gives %s", status.name()));
    expect_events(MEM_ACCESS_WRITE_BACK, Deleted, 1, 1);
    wait_quiet(20000);
  endtask

  // Evict an SA of tenant 1 with a write-back that fails, through a miss in its set
  task automatic block_by_eviction(input int sa, input int other);
    write_errors[sa] = 1;
    send(1, sa);
    wait_quiet(20000);
    send(1, other);
    wait_quiet(20000);
    expect_events(MEM_ACCESS_WRITE_BACK, sa, 1, 1);
    if (!is_blocked(sa)) fail($sformatf("the model did not block SA %0d", sa));
  endtask

  // Send packets of a held tenant and check how the model says each must leave the cache
  task automatic send_and_check(input int tenant, input int sa, input int number,
                                input logic drop);
    hold_tenant[tenant] = 1'b1;
    for (int i = 0; i < number; i++) send(tenant, sa);
    repeat (3000) @(posedge clk);
    check_held_queue(tenant, number, drop);
    hold_tenant[tenant] = 1'b0;
    wait_quiet(20000);
  endtask

  // A blocked SA's miss is dropped with no fill, its hits and other SAs go on
  task automatic test_blocked_miss();
    localparam int Sa = 40;
    localparam int Other = 40 + CACHE_SETS;
    localparam int Third = 40 + 2 * CACHE_SETS;
    int reads;
    set_tenant(1, 4, 100);
    set_way_limit = (CACHE_WAY_W + 1)'(1);
    put_record(Sa, 1);
    put_record(Other, 1);
    put_record(Third, 1);
    block_by_eviction(Sa, Other);

    $display("packets of blocked SA %0d miss and are dropped under SA_INVALID", Sa);
    reads = read_count[Sa];
    send_and_check(1, Sa, 3, is_blocked(Sa));
    if (read_count[Sa] != reads) fail($sformatf("blocked SA %0d was read again", Sa));

    $display("SA %0d in the same set still fills and applies", Third);
    send_and_check(1, Third, 2, is_blocked(Third));
    if (read_count[Third] != 1) fail($sformatf("SA %0d read %0d times", Third, read_count[Third]));
    if (write_count.exists(Sa) && write_count[Sa] != 1) fail("blocked SA written back again");
  endtask

  // A miss that waits on the failing write-back of its SA drops the record it reads
  task automatic test_blocked_inflight();
    localparam int Sa = 41;
    localparam int Other = 41 + CACHE_SETS;
    int reads;
    set_tenant(1, 4, 100);
    set_way_limit = (CACHE_WAY_W + 1)'(1);
    put_record(Sa, 1);
    put_record(Other, 1);
    write_latency_min = 3000;
    write_latency_max = 3200;
    write_errors[Sa] = 1;
    send(1, Sa);
    wait_quiet(20000);

    $display("SA %0d is evicted and misses again while its write-back is in flight", Sa);
    hold_tenant[1] = 1'b1;
    send(1, Other);
    repeat (600) @(posedge clk);
    for (int i = 0; i < 3; i++) send(1, Sa);
    repeat (6000) @(posedge clk);
    expect_events(MEM_ACCESS_WRITE_BACK, Sa, 1, 1);
    if (queue[1].size() != 4) fail($sformatf("%0d of 4 packets queued", queue[1].size()));
    foreach (queue[1][j]) begin
      if (int'(queue[1][j].pkt.sa) == Sa && (queue[1][j].action != ACTION_DROP ||
          queue[1][j].drop_reason != DROP_SA_INVALID) != !is_blocked(Sa))
        fail($sformatf("packet of SA %0d queued as %s under %s", Sa,
             queue[1][j].action.name(), queue[1][j].drop_reason.name()));
    end
    hold_tenant[1] = 1'b0;
    wait_quiet(20000);

    $display("the stale record is not installed, so the next packet is dropped with no fill");
    reads = read_count[Sa];
    send_and_check(1, Sa, 2, is_blocked(Sa));
    if (read_count[Sa] != reads) fail($sformatf("blocked SA %0d was read again", Sa));
  endtask

  // Commands on a blocked SA: a lock reports it, a delete written OKAY and an install clear it
  task automatic test_blocked_commands();
    localparam int Sa = 42;
    localparam int Other = 42 + CACHE_SETS;
    localparam int Added = 43;
    localparam int AddedOther = 43 + CACHE_SETS;
    cmd_status_e status;
    slot_t slot;
    int reads;
    set_tenant(1, 4, 100);
    set_way_limit = (CACHE_WAY_W + 1)'(1);
    put_record(Sa, 1);
    put_record(Other, 1);
    put_record(Added, 1);
    put_record(AddedOther, 1);
    block_by_eviction(Sa, Other);

    $display("a lock of blocked SA %0d reads the old record and reports the block", Sa);
    $display("packets that join its fill are dropped under SA_INVALID");
    reads = read_count[Sa];
    hold_tenant[1] = 1'b1;
    fork
      command(CACHE_OP_LOCK, 1, Sa, '0, status, slot);
      begin
        repeat (60) @(posedge clk);
        for (int i = 0; i < 2; i++) send(1, Sa);
      end
    join
    repeat (300) @(posedge clk);
    check_held_queue(1, 2, is_blocked(Sa));
    hold_tenant[1] = 1'b0;
    if (status != STATUS_OK) fail($sformatf("lock gives %s", status.name()));
    if (last_blocked !== is_blocked(Sa)) fail("lock does not report the blocked SA");
    if (read_count[Sa] != reads + 1) fail("lock of a blocked SA did not read its record");
    command(CACHE_OP_UNLOCK, 1, Sa, '0, status, slot);

    $display("a lock that asks to be refused reads nothing and holds nothing");
    reads = read_count[Sa];
    refuse_blocked = 1'b1;
    command(CACHE_OP_LOCK, 1, Sa, '0, status, slot);
    if (status != (is_blocked(Sa) ? STATUS_MEM_ERROR : STATUS_OK))
      fail($sformatf("refused lock gives %s", status.name()));
    command(CACHE_OP_UNLOCK, 1, Sa, '0, status, slot);
    refuse_blocked = 1'b0;
    if (read_count[Sa] != reads) fail("refused lock read the record");

    $display("the unlock leaves no line, so packets are still dropped with no fill");
    reads = read_count[Sa];
    send_and_check(1, Sa, 2, is_blocked(Sa));
    if (read_count[Sa] != reads) fail($sformatf("blocked SA %0d was read again", Sa));
    if (write_count[Sa] != 1) fail("blocked SA written back after its lock");

    $display("a flush of the tenant leaves the block");
    command(CACHE_OP_FLUSH, 1, 0, '0, status, slot);
    if (status != STATUS_OK) fail($sformatf("flush gives %s", status.name()));
    send_and_check(1, Sa, 1, is_blocked(Sa));

    $display("a delete runs as usual and its write-back answered OKAY clears the block");
    command(CACHE_OP_LOCK, 1, Sa, '0, status, slot);
    if (status != STATUS_OK || last_blocked !== 1'b1)
      fail($sformatf("lock before delete gives %s blocked %0b", status.name(), last_blocked));
    command(CACHE_OP_DELETE, 1, Sa, '0, status, slot);
    command(CACHE_OP_UNLOCK, 1, Sa, '0, status, slot);
    expect_record[Sa] = host[Sa];
    expect_record[Sa][8*0+:8] = 8'd0;
    expect_record[Sa][8*2+3] = 1'b1;
    command(CACHE_OP_DRAIN, 1, Sa, '0, status, slot);
    if (status != STATUS_OK) fail($sformatf("drain of the delete gives %s", status.name()));
    wait_quiet(20000);
    if (is_blocked(Sa)) fail("the model kept the block after the delete");
    reads = read_count[Sa];
    send_and_check(1, Sa, 1, 1'b1);
    if (read_count[Sa] != reads + 1) fail("deleted SA was not read after its block cleared");

    $display("a delete whose write-back fails blocks SA %0d", Added);
    send(1, Added);
    wait_quiet(20000);
    command(CACHE_OP_LOCK, 1, Added, '0, status, slot);
    if (last_blocked !== is_blocked(Added)) fail("lock reports a block that is not there");
    command(CACHE_OP_DELETE, 1, Added, '0, status, slot);
    command(CACHE_OP_UNLOCK, 1, Added, '0, status, slot);
    write_errors[Added] = 1;
    expect_record[Added][8*0+:8] = 8'd0;
    expect_record[Added][8*2+3] = 1'b1;
    command(CACHE_OP_DRAIN, 1, Added, '0, status, slot);
    if (status != STATUS_MEM_ERROR) fail($sformatf("failed delete gives %s", status.name()));
    expect_events(MEM_ACCESS_WRITE_BACK, Added, 1, 1);
    if (!is_blocked(Added)) fail("the model did not block the failed delete");

    $display("a lock still finds the valid record, then the driver clears it and adds again");
    command(CACHE_OP_LOCK, 1, Added, '0, status, slot);
    if (status != STATUS_OK || last_blocked !== 1'b1)
      fail($sformatf("lock of a failed delete gives %s blocked %0b", status.name(), last_blocked));
    command(CACHE_OP_UNLOCK, 1, Added, '0, status, slot);
    host[Added][8*0+:8] = 8'd0;
    command(CACHE_OP_LOCK, 1, Added, '0, status, slot);
    if (status != STATUS_NO_SA || last_blocked !== 1'b1)
      fail($sformatf("lock of a cleared record gives %s blocked %0b", status.name(), last_blocked));
    begin
      crypto_ctx_t ctx;
      ctx = new_context(Added, 1, 3);
      command(CACHE_OP_INSTALL, 1, Added, ctx, status, slot);
      expect_record[Added] = record_of_context(ctx, 64'd1);
      expect_key[Added] = key_of(Added, 3);
      expect_valid[Added] = 1'b1;
    end
    command(CACHE_OP_UNLOCK, 1, Added, '0, status, slot);
    send_and_check(1, Added, 2, is_blocked(Added));

    $display("once written back OKAY, the added SA fills again");
    command(CACHE_OP_FLUSH, 1, 0, '0, status, slot);
    if (status != STATUS_OK) fail($sformatf("flush gives %s", status.name()));
    reads = read_count[Added];
    send_and_check(1, Added, 2, is_blocked(Added));
    if (read_count[Added] != reads + 1) fail("added SA was not read after the flush");
  endtask

  // Reset clears every block, and packets wait while the blocked store is swept
  task automatic test_blocked_reset();
    localparam int Sa = 44;
    localparam int Other = 44 + CACHE_SETS;
    set_tenant(1, 4, 100);
    set_way_limit = (CACHE_WAY_W + 1)'(1);
    put_record(Sa, 1);
    put_record(Other, 1);
    block_by_eviction(Sa, Other);
    send_and_check(1, Sa, 1, is_blocked(Sa));

    $display("reset, then packets sent at once wait for the sweep and fill");
    reset_engine(1);
    next_seen.delete();
    next_sent.delete();
    for (int t = 0; t < TENANTS; t++) queue[t].delete();
    set_tenant(1, 4, 100);
    host[Sa] = expect_record[Sa];
    read_count.delete();
    send_and_check(1, Sa, 2, is_blocked(Sa));
    if (read_count[Sa] != 1) fail($sformatf("SA %0d read %0d times after reset", Sa, read_count[Sa]));
  endtask

  // A record expired on a lease error keeps flags bit 6 through a fill and a write-back
  task automatic test_lease_expired_kept();
    localparam int Sa = 45;
    localparam int Other = 45 + CACHE_SETS;
    set_tenant(1, 4, 100);
    set_way_limit = (CACHE_WAY_W + 1)'(1);
    put_record(Other, 1);
    put_record(Sa, 1);
    host[Sa][8*2+4] = 1'b1;
    host[Sa][8*2+6] = 1'b1;
    expect_record[Sa] = host[Sa];

    $display("SA %0d fills from a record expired on a lease error and is evicted", Sa);
    send(1, Sa);
    wait_quiet(20000);
    if (!field_lease_expired[last_slot[Sa]]) fail("fill did not pass on the lease-error expiry");
    send(1, Other);
    wait_quiet(20000);
    if (!write_count.exists(Sa) || write_count[Sa] != 1) fail("the victim was not written back");
  endtask

  // A write-back whose sequencing answer waits on a failing renewal records the hard expiry
  task automatic test_wb_after_renewal_error();
    localparam int Sa = 46;
    localparam int Other = 46 + CACHE_SETS;
    set_tenant(1, 4, 100);
    set_way_limit = (CACHE_WAY_W + 1)'(1);
    put_record(Sa, 1);
    put_record(Other, 1);
    send(1, Sa);
    wait_quiet(20000);

    $display("SA %0d is evicted while its renewal is in flight, and the renewal fails", Sa);
    renewal_error_slot = int'(last_slot[Sa]);
    expect_record[Sa][8*2+4] = 1'b1;
    expect_record[Sa][8*2+6] = 1'b1;
    send(1, Other);
    wait_quiet(20000);
    if (!write_count.exists(Sa) || write_count[Sa] != 1) fail("the victim was not written back");
    if (renewal_error_slot != -1) fail("the write-back never read the slot of the renewal");
  endtask

  // A flush writes a tenant back a few lines at a time, so another tenant's dirty misses go on
  // A thrasher at its occupancy cap keeps its overflow lines pinned while a second tenant, with no
  // ways of its own, misses into overflow lines. The thrasher holds at most its MSHR cap of them.
  task automatic test_overflow_cap();
    localparam int Thrasher = 0;
    localparam int Other = 1;
    localparam int ThrasherMshrs = 8;
    localparam int OtherMshrs = 4;
    localparam int ThrashSas = 40;
    localparam int OtherSas = 12;
    localparam int ServeCycles = 30000;
    int held_lines;
    int served_before;
    int waited;
    logic held_slot[int];
    set_way_limit = 4'd8;
    set_tenant(Thrasher, ThrasherMshrs, 2);
    set_tenant(Other, OtherMshrs, 0);
    put_record(100, Thrasher);
    put_record(101, Thrasher);
    for (int k = 0; k < ThrashSas; k++) put_record(1000 + k, Thrasher);
    for (int k = 0; k < OtherSas; k++) put_record(2000 + k, Other);

    $display("tenant %0d fills its occupancy cap of two ways", Thrasher);
    send(Thrasher, 100);
    send(Thrasher, 101);
    wait_quiet(20000);

    $display("tenant %0d misses on %0d SAs of other sets with its queue held", Thrasher, ThrashSas);
    hold_tenant[Thrasher] = 1'b1;
    for (int k = 0; k < ThrashSas; k++) send(Thrasher, 1000 + k);
    repeat (8000) @(posedge clk);
    foreach (queue[Thrasher][i]) begin
      slot_t slot;
      slot = queue[Thrasher][i].slot;
      if (slot >= SLOT_W'(CACHE_LINES)) held_slot[int'(slot)] = 1'b1;
    end
    held_lines = held_slot.num();
    $display("tenant %0d holds %0d overflow lines, %0d packets queued, %0d parked", Thrasher,
             held_lines, queue[Thrasher].size(), pending[Thrasher].size());
    if (held_lines > ThrasherMshrs)
      fail($sformatf("tenant %0d holds %0d overflow lines, above its MSHR cap of %0d", Thrasher,
                     held_lines, ThrasherMshrs));
    if (held_lines == 0) fail("the thrasher took no overflow line");
    if (pending[Thrasher].size() == 0) fail("the thrasher never parked at its overflow cap");

    $display("tenant %0d misses on %0d SAs into overflow lines", Other, OtherSas);
    served_before = fills_served[Other];
    for (int k = 0; k < OtherSas; k++) send(Other, 2000 + k);
    waited = 0;
    while ((fills_served[Other] - served_before < OtherSas || queue[Other].size() != 0) &&
           waited < ServeCycles) begin
      @(posedge clk);
      waited++;
    end
    $display("tenant %0d: %0d of %0d fills served in %0d cycles", Other,
             fills_served[Other] - served_before, OtherSas, waited);
    if (fills_served[Other] - served_before != OtherSas)
      fail($sformatf("tenant %0d got %0d of %0d fills while the thrasher held its lines", Other,
                     fills_served[Other] - served_before, OtherSas));
    for (int k = 0; k < OtherSas; k++) begin
      if (next_seen[2000+k] != 1) fail($sformatf("packet of SA %0d not dispatched", 2000 + k));
      else if (last_slot[2000+k] < CACHE_LINES)
        fail($sformatf("SA %0d of tenant %0d took a way despite its cap of zero", 2000 + k, Other));
    end
    if (queue[Thrasher].size() == 0) fail("the thrasher's packets left before the check");

    $display("release the thrasher and drain");
    hold_tenant[Thrasher] = 1'b0;
    wait_quiet(200000);
    for (int k = 0; k < ThrashSas; k++) begin
      if (read_count[1000+k] != 1)
        fail($sformatf("SA %0d filled %0d times", 1000 + k, read_count[1000+k]));
    end
  endtask

  // A thrasher at its occupancy cap, whose queue is held and let go in turns, misses on every
  // packet while a tenant with no ways sends several packets on each of 16 SAs
  task automatic test_overflow_shared();
    localparam int Thrasher = 0;
    localparam int Other = 1;
    localparam int OtherSas = 16;
    localparam int StormCycles = 60000;
    int thrash_sa;
    set_way_limit = 4'd8;
    set_tenant(Thrasher, 8, 4);
    set_tenant(Other, 8, 0);
    for (int k = 0; k < 1600; k++) put_record(1000 + k, Thrasher);
    for (int k = 0; k < OtherSas; k++) put_record(4000 + k, Other);

    $display("storm of %0d cycles", StormCycles);
    thrash_sa = 0;
    for (int c = 0; c < StormCycles; c += 4) begin
      hold_tenant[Thrasher] = (c % 4000) < 3000;
      if (c % 80 == 0 && thrash_sa < 1600) begin
        send(Thrasher, 1000 + thrash_sa);
        thrash_sa++;
      end
      if (c % 40 == 20) send(Other, 4000 + $urandom_range(OtherSas - 1, 0));
      repeat (4) @(posedge clk);
    end
    $display("tenant %0d: %0d fills served, %0d parks", Other, fills_served[Other],
             pending_parks[Other]);
    if (fills_served[Other] == 0) fail("no fill of the tenant without ways was served in the storm");
    hold_tenant[Thrasher] = 1'b0;
    wait_quiet(300000);
  endtask

  task automatic test_flush_isolation();
    localparam int Flushed = 10;
    localparam int Other = 11;
    localparam int FlushSas = 64;
    cmd_status_e status;
    slot_t slot;
    int sent;
    int served_before;
    logic flushing;
    set_way_limit = 4'd8;
    set_tenant(Flushed, 8, 400);
    set_tenant(Other, 8, 4);
    for (int k = 0; k < FlushSas; k++) put_record(6000 + k, Flushed);
    for (int k = 0; k < 200; k++) put_record(7000 + k, Other);

    $display("tenant %0d dirties %0d lines, tenant %0d fills its cap of four", Flushed, FlushSas,
             Other);
    for (int k = 0; k < FlushSas; k++) send(Flushed, 6000 + k);
    for (int k = 0; k < 4; k++) send(Other, 7000 + k);
    wait_quiet(40000);

    write_latency_min = 3000;
    write_latency_max = 3500;
    latency_min = 200;
    latency_max = 400;
    served_before = fills_served[Other];
    pending_parks[Other] = 0;
    sent = 0;
    flushing = 1'b1;
    $display("flush tenant %0d while tenant %0d misses on dirty victims", Flushed, Other);
    fork
      begin
        command(CACHE_OP_FLUSH, Flushed, 0, '0, status, slot);
        flushing = 1'b0;
      end
      begin
        while (flushing) begin
          send(Other, 7004 + sent);
          sent++;
          repeat (100) @(posedge clk);
        end
      end
    join
    $display("%0d misses sent during the flush, %0d served, %0d parked", sent,
             fills_served[Other] - served_before, pending_parks[Other]);
    if (status != STATUS_OK) fail($sformatf("flush gives %s", status.name()));
    if (fills_served[Other] - served_before < sent - 8)
      fail("dirty misses of another tenant were held up by the flush");
    if (pending_parks[Other] != 0) fail("dirty misses of another tenant parked during the flush");
    wait_quiet(100000);
    for (int k = 0; k < FlushSas; k++) begin
      if (!write_count.exists(6000 + k) || write_count[6000+k] != 1)
        fail($sformatf("SA %0d not written back once by the flush", 6000 + k));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Lease writes of fills, with the sequencing unit attached

  task automatic require_sequencing_unit();
    if (!SequencingUnit) fail($sformatf("%s needs the sequencing unit attached", test_name));
  endtask

  typedef logic [63:0] lease_list_t[$];

  task automatic wait_leases();
    while (lease_jobs.size() != 0) @(posedge clk);
  endtask

  // A fill writes a lease only for a usable record of an outbound SA that is not expired on a
  // lease error, and it writes S + SEQ_LEASE, whichever tenant missed. No number is issued here,
  // so a write-back stores S. The record is taken once every lease write already made has its
  // answer.
  task automatic model_fill(input int sa, input int tenant, inout lease_list_t leases);
    record_t r;
    wait_leases();
    r = host.exists(sa) ? host[sa] : '0;
    if (record_drop(sa, int'(r[8*1+:8])) == DROP_NONE && !r[8*2+0] && !r[8*2+6]) begin
      leases.push_back(r[8*LeaseOffset+:64] + 64'(LeaseLength));
      if (expect_record.exists(sa)) expect_record[sa][8*LeaseOffset+:64] = r[8*LeaseOffset+:64];
    end
  endtask

  // SA_ADD of an outbound SA starts at sequence number 1 and leases from there
  function automatic lease_list_t model_add(input crypto_ctx_t ctx);
    lease_list_t leases;
    if (ctx.cfg.dir == DIR_OUT) leases.push_back(64'd1 + 64'(LeaseLength));
    return leases;
  endfunction

  // Take the lease writes of one SA and compare them, in order, with the model
  task automatic expect_leases(input int sa, input lease_list_t leases);
    logic [63:0] seen[$];
    repeat (200) @(posedge clk);
    wait_leases();
    repeat (100) @(posedge clk);
    for (int i = 0; i < lease_log.size();) begin
      if (lease_log[i].sa == sa) begin
        seen.push_back(lease_log[i].value);
        lease_log.delete(i);
      end else begin
        i++;
      end
    end
    $display("SA %0d: %0d lease writes, %0d expected", sa, seen.size(), leases.size());
    if (seen.size() != leases.size()) begin
      fail($sformatf("SA %0d has %0d lease writes, expected %0d", sa, seen.size(), leases.size()));
    end else begin
      foreach (leases[i]) begin
        if (seen[i] != leases[i])
          fail($sformatf("lease %0d of SA %0d is %0d, expected %0d", i, sa, seen[i], leases[i]));
      end
    end
  endtask

  task automatic flush_tenant(input int tenant);
    cmd_status_e status;
    slot_t slot;
    command(CACHE_OP_FLUSH, tenant, 0, '0, status, slot);
    if (status != STATUS_OK) fail($sformatf("flush of tenant %0d gives %s", tenant, status.name()));
  endtask

  // The cache's part of STATS_READ, SA_UPDATE with the SA's own fields and SA_DELETE
  task automatic stats_read(input int tenant, input int sa, output cmd_status_e status);
    slot_t slot;
    cmd_status_e unlocked;
    command(CACHE_OP_LOCK, tenant, sa, '0, status, slot);
    command(CACHE_OP_UNLOCK, tenant, sa, '0, unlocked, slot);
  endtask

  task automatic change_sa(input int tenant, input int sa, input cache_op_e op);
    cmd_status_e status;
    slot_t slot;
    command(CACHE_OP_LOCK, tenant, sa, '0, status, slot);
    if (status != STATUS_OK) fail($sformatf("lock before %s gives %s", op.name(), status.name()));
    command(op, tenant, sa, last_ctx, status, slot);
    command(CACHE_OP_UNLOCK, tenant, sa, '0, status, slot);
    if (op == CACHE_OP_DELETE) begin
      expect_record[sa][8*0+:8] = 8'd0;
      expect_record[sa][8*2+3]  = 1'b1;
    end
    command(CACHE_OP_DRAIN, tenant, sa, '0, status, slot);
    if (status != STATUS_OK) fail($sformatf("drain after %s gives %s", op.name(), status.name()));
  endtask

  // Fill the line of one SA from every kind of client in turn, each after a flush: packets of the
  // SA's own direction, STATS_READ, a packet of the other direction, SA_UPDATE and SA_DELETE
  task automatic fill_by_every_client(input int tenant, input int sa, input dir_e dir,
                                      inout lease_list_t leases);
    cmd_status_e status;
    dir_e other;
    other = dir == DIR_IN ? DIR_OUT : DIR_IN;
    $display("SA %0d of direction %s carries three packets, then tenant %0d is flushed", sa,
             dir.name(), tenant);
    model_fill(sa, tenant, leases);
    for (int i = 0; i < 3; i++) send(tenant, sa, ACTION_APPLY, dir);
    wait_quiet(20000);
    flush_tenant(tenant);

    $display("STATS_READ of the flushed SA fills its line");
    model_fill(sa, tenant, leases);
    stats_read(tenant, sa, status);
    if (status != STATUS_OK) fail($sformatf("lock for STATS_READ gives %s", status.name()));
    flush_tenant(tenant);

    $display("a packet of direction %s that names the SA fills its line", other.name());
    model_fill(sa, tenant, leases);
    send(tenant, sa, ACTION_APPLY, other);
    wait_quiet(20000);
    flush_tenant(tenant);

    $display("SA_UPDATE fills the line, then a flush writes it back");
    model_fill(sa, tenant, leases);
    change_sa(tenant, sa, CACHE_OP_UPDATE);
    flush_tenant(tenant);

    $display("SA_DELETE after the flush fills the line and writes the deleted record");
    model_fill(sa, tenant, leases);
    change_sa(tenant, sa, CACHE_OP_DELETE);
    expect_leases(sa, leases);
  endtask

  // Fills of an inbound SA write no lease, whatever the item that missed
  task automatic test_lease_inbound();
    localparam int Tenant = 6;
    localparam int Sa = 9;
    lease_list_t leases;
    require_sequencing_unit();
    set_tenant(Tenant, 4, 100);
    put_record(Sa, Tenant);
    host[Sa][8*2+0]   = 1'b1;
    expect_record[Sa] = host[Sa];
    fill_by_every_client(Tenant, Sa, DIR_IN, leases);
  endtask

  // SA_ADD over an invalid record writes the lease of the new SA alone, under the new tenant
  task automatic test_lease_add_over_invalid();
    localparam int OldTenant = 3;
    localparam int NewTenant = 44;
    int added[2] = '{7, 7 + CACHE_SETS};
    lease_list_t leases[int];
    cmd_status_e status;
    slot_t slot;
    require_sequencing_unit();
    set_tenant(NewTenant, 4, 100);
    foreach (added[i]) begin
      put_record(added[i], OldTenant, Epoch, 1'b0);
      host[added[i]][8*LeaseOffset+:64] = 64'd1000;
      expect_record[added[i]] = host[added[i]];
    end
    lease_errors[added[1]] = 4;

    foreach (added[i]) begin
      crypto_ctx_t ctx;
      $display("tenant %0d adds outbound SA %0d over an invalid record of tenant %0d%s", NewTenant,
               added[i], OldTenant, i == 1 ? ", lease writes answered with errors" : "");
      ctx = new_context(added[i], NewTenant, 1);
      leases[added[i]] = {};
      model_fill(added[i], NewTenant, leases[added[i]]);
      command(CACHE_OP_LOCK, NewTenant, added[i], '0, status, slot);
      if (status != STATUS_NO_SA) fail($sformatf("lock before SA_ADD gives %s", status.name()));
      leases[added[i]] = {leases[added[i]], model_add(ctx)};
      command(CACHE_OP_INSTALL, NewTenant, added[i], ctx, status, slot);
      command(CACHE_OP_UNLOCK, NewTenant, added[i], '0, status, slot);
      repeat (3000) @(posedge clk);
      expect_leases(added[i], leases[added[i]]);
    end
    expect_events(MEM_ACCESS_LEASE, added[1], NewTenant, leases[added[1]].size());
  endtask

  // Records of another epoch, deleted or invalid take no lease on any fill, and a record of another
  // tenant takes its owner's lease whoever missed
  task automatic test_lease_unusable();
    localparam int Tenant = 2;
    int bad_sa[4] = '{20, 21, 22, 23};
    lease_list_t leases[int];
    cmd_status_e status;
    slot_t slot;
    crypto_ctx_t ctx;
    require_sequencing_unit();
    set_tenant(Tenant, 4, 100);
    set_tenant(3, 4, 100);
    put_record(20, Tenant, Epoch + 1);
    put_record(21, 3);
    expect_valid[21] = 1'b0;
    put_record(22, Tenant);
    host[22][8*2+3]  = 1'b1;
    expect_valid[22] = 1'b0;
    put_record(23, Tenant, Epoch, 1'b0);

    $display("packets of tenant %0d fill lines from unusable outbound records", Tenant);
    foreach (bad_sa[i]) begin
      leases[bad_sa[i]] = {};
      model_fill(bad_sa[i], Tenant, leases[bad_sa[i]]);
      for (int k = 0; k < 2; k++) send(Tenant, bad_sa[i]);
    end
    wait_quiet(20000);
    flush_tenant(Tenant);
    flush_tenant(3);

    $display("STATS_READ fills the same records again");
    foreach (bad_sa[i]) begin
      model_fill(bad_sa[i], Tenant, leases[bad_sa[i]]);
      stats_read(Tenant, bad_sa[i], status);
      if (status == STATUS_OK) fail($sformatf("lock of unusable SA %0d gives OK", bad_sa[i]));
    end

    $display("SA_ADD over the record of another epoch");
    ctx = new_context(20, Tenant, 1);
    model_fill(20, Tenant, leases[20]);
    command(CACHE_OP_LOCK, Tenant, 20, '0, status, slot);
    leases[20] = {leases[20], model_add(ctx)};
    command(CACHE_OP_INSTALL, Tenant, 20, ctx, status, slot);
    command(CACHE_OP_UNLOCK, Tenant, 20, '0, status, slot);
    foreach (bad_sa[i]) expect_leases(bad_sa[i], leases[bad_sa[i]]);
  endtask

  // A usable outbound record takes its lease on packet and command fills alike
  task automatic test_lease_outbound();
    localparam int Tenant = 2;
    localparam int Sa = 30;
    localparam int Failing = 31;
    lease_list_t leases;
    lease_list_t failing_leases;
    require_sequencing_unit();
    set_tenant(Tenant, 4, 100);
    put_record(Sa, Tenant);
    put_record(Failing, Tenant);
    fill_by_every_client(Tenant, Sa, DIR_OUT, leases);

    $display("the lease write of a packet fill of SA %0d is answered with an error", Failing);
    lease_errors[Failing] = 1;
    model_fill(Failing, Tenant, failing_leases);
    send(Tenant, Failing);
    wait_quiet(20000);
    expect_leases(Failing, failing_leases);
    expect_events(MEM_ACCESS_LEASE, Failing, Tenant, failing_leases.size());
  endtask


  // ---------------------------------------------------------------------------------------------
  // SAs shared by tenants whose ranges overlap: tenant 31 owns the SAs, tenant 30 names them too

  localparam int Foreign = 30;
  localparam int Owner = 31;

  // Every MSHR must be free once the traffic has drained
  task automatic check_mshrs_free();
    if (tb_mcx_sa_cache.dut.entry_valid != '0)
      fail($sformatf("MSHRs %08h still held after the traffic", tb_mcx_sa_cache.dut.entry_valid));
  endtask

  task automatic check_outcomes(input int tenant, input int applied, input int ownership,
                                input int invalid);
    $display("tenant %0d: %0d applied, %0d dropped under OWNERSHIP, %0d under SA_INVALID", tenant,
             outcome_count[tenant][0], outcome_count[tenant][1], outcome_count[tenant][2]);
    if (outcome_count[tenant][0] != applied || outcome_count[tenant][1] != ownership ||
        outcome_count[tenant][2] != invalid)
      fail($sformatf("tenant %0d outcomes %0d %0d %0d, expected %0d %0d %0d", tenant,
                     outcome_count[tenant][0], outcome_count[tenant][1],
                     outcome_count[tenant][2], applied, ownership, invalid));
  endtask

  task automatic shared_setup();
    order_by_owner = 1'b1;
    check_outcome = 1'b1;
    set_tenant(Foreign, 4, 100);
    set_tenant(Owner, 4, 100);
  endtask

  // A non-owner's fill or lock leaves a line that the owner hits
  task automatic test_owner_after_foreign();
    cmd_status_e status;
    slot_t slot;
    shared_setup();
    put_record(1060, Owner);
    put_record(1061, Owner);

    $display("tenant %0d fills SA 1060 of tenant %0d, then the owner sends on it", Foreign, Owner);
    send(Foreign, 1060);
    wait_quiet(20000);
    for (int i = 0; i < 4; i++) send(Owner, 1060);
    wait_quiet(20000);
    if (read_count[1060] != 1) fail($sformatf("SA 1060 read %0d times", read_count[1060]));

    $display("tenant %0d locks and unlocks SA 1061, then the owner sends on it", Foreign);
    command(CACHE_OP_LOCK, Foreign, 1061, '0, status, slot);
    if (status != STATUS_OWNERSHIP) fail($sformatf("lock of another tenant's SA gives %s",
                                                   status.name()));
    command(CACHE_OP_UNLOCK, Foreign, 1061, '0, status, slot);
    for (int i = 0; i < 4; i++) send(Owner, 1061);
    wait_quiet(20000);
    if (read_count[1061] != 1) fail($sformatf("SA 1061 read %0d times", read_count[1061]));
    check_outcomes(Owner, 8, 0, 0);
    check_outcomes(Foreign, 0, 1, 0);
    check_mshrs_free();
  endtask

  // Send packets of both tenants while one fill of the SA is outstanding
  task automatic send_during_fill(input int first, input int sa, input int tenants[$],
                                  input dir_e dirs[$]);
    latency_min = 1500;
    latency_max = 1500;
    send(first, sa);
    repeat (200) @(posedge clk);
    foreach (tenants[i]) send(tenants[i], sa, ACTION_APPLY, dirs[i]);
    wait_quiet(20000);
    if (read_count[sa] != 1) fail($sformatf("SA %0d read %0d times", sa, read_count[sa]));
  endtask

  // The owner's packets merge onto a fill that a non-owner started
  task automatic test_owner_merges_foreign_fill();
    shared_setup();
    put_record(1060, Owner);
    $display("tenant %0d starts the fill of SA 1060, three packets of the owner follow", Foreign);
    send_during_fill(Foreign, 1060, '{Owner, Owner, Owner}, '{DIR_OUT, DIR_OUT, DIR_OUT});
    check_outcomes(Owner, 3, 0, 0);
    check_outcomes(Foreign, 0, 1, 0);
    check_mshrs_free();
  endtask

  // A non-owner's packets merge onto the owner's fill, in one direction and then in both
  task automatic test_foreign_merges_owner_fill();
    shared_setup();
    put_record(1060, Owner);
    put_record(1062, Owner);
    $display("the owner starts the fill of SA 1060, three packets of tenant %0d follow", Foreign);
    send_during_fill(Owner, 1060, '{Foreign, Foreign, Foreign}, '{DIR_OUT, DIR_OUT, DIR_OUT});
    check_outcomes(Owner, 1, 0, 0);
    check_outcomes(Foreign, 0, 3, 0);

    $display("both tenants send in both directions during the owner's fill of SA 1062");
    send_during_fill(Owner, 1062, '{Foreign, Owner, Foreign, Owner, Owner, Foreign, Foreign},
                     '{DIR_IN, DIR_IN, DIR_OUT, DIR_OUT, DIR_IN, DIR_IN, DIR_OUT});
    check_outcomes(Owner, 5, 0, 0);
    check_outcomes(Foreign, 0, 7, 0);
    check_mshrs_free();
  endtask

  // Followers of both tenants wait out an owner's lock for SA_UPDATE
  task automatic test_follow_command_lock();
    cmd_status_e status;
    slot_t slot;
    shared_setup();
    put_record(1063, Owner);
    latency_min = 1500;
    latency_max = 1500;
    $display("the owner locks SA 1063 for SA_UPDATE while both tenants send on it");
    hold_tenant[Owner] = 1'b1;
    fork
      begin
        command(CACHE_OP_LOCK, Owner, 1063, '0, status, slot);
        if (status != STATUS_OK) fail($sformatf("owner's lock gives %s", status.name()));
        for (int i = 0; i < 2; i++) begin
          send(Foreign, 1063);
          send(Owner, 1063, ACTION_APPLY, DIR_IN);
          send(Owner, 1063);
        end
        repeat (300) @(posedge clk);
        command(CACHE_OP_UPDATE, Owner, 1063, last_ctx, status, slot);
        command(CACHE_OP_UNLOCK, Owner, 1063, '0, status, slot);

        // Every packet was sent before the update, so the drain waits for all the owner's
        fork
          begin
            command(CACHE_OP_DRAIN, Owner, 1063, '0, status, slot);
            if (status != STATUS_OK) fail($sformatf("drain gives %s", status.name()));
            if (outcome_count[Owner][0] != 8 || unpins.size() != 0 || ctx_waits.size() != 0)
              fail($sformatf("drain finished with %0d of 8 old packets dispatched, %0d not unpinned",
                             outcome_count[Owner][0], unpins.size() + ctx_waits.size()));
          end
          begin
            repeat (200) @(posedge clk);
            $display("releasing the owner's old-version packets");
            hold_tenant[Owner] = 1'b0;
          end
        join
      end
      begin
        repeat (300) @(posedge clk);
        for (int i = 0; i < 2; i++) begin
          send(Foreign, 1063);
          send(Owner, 1063);
          send(Owner, 1063, ACTION_APPLY, DIR_IN);
          send(Foreign, 1063, ACTION_APPLY, DIR_IN);
        end
      end
    join
    wait_quiet(20000);
    if (read_count[1063] != 1) fail($sformatf("SA 1063 read %0d times", read_count[1063]));
    check_outcomes(Owner, 8, 0, 0);
    check_outcomes(Foreign, 0, 6, 0);
    check_mshrs_free();
  endtask

  // Count the lists that the cache started beside a leader, to show that a test reached them, and
  // the locks granted at a leader's end, which never happen
  int end_grants;
  int lock_waits;
  int followers_started;
  always @(posedge clk) begin
    if (rst_n && tb_mcx_sa_cache.dut.d_done && tb_mcx_sa_cache.dut.grant_valid &&
        tb_mcx_sa_cache.dut.d_item.kind == mcx_cache_pkg::STAGE_END)
      end_grants++;
    if (rst_n && tb_mcx_sa_cache.dut.d_done && tb_mcx_sa_cache.dut.alloc &&
        tb_mcx_sa_cache.dut.alloc_follower)
      followers_started++;
    if (rst_n && tb_mcx_sa_cache.dut.u_read.cmd_op_valid &&
        tb_mcx_sa_cache.dut.u_read.cmd_op_item.kind == mcx_cache_pkg::STAGE_LOCK &&
        tb_mcx_sa_cache.dut.u_read.lock_ending)
      lock_waits++;
  end

  // A lock that arrives while a leader still releases its followers waits for the leader's end,
  // then takes the line as a hit
  task automatic test_lock_waits_ending_leader();
    cmd_status_e status;
    slot_t slot;
    int listed;
    shared_setup();
    set_tenant(40, 4, 100);
    put_record(1064, Owner);
    latency_min = 1500;
    latency_max = 1500;
    end_grants = 0;
    lock_waits = 0;
    $display("tenant %0d starts the fill of SA 1064 and the owner's packets follow", Foreign);
    send(Foreign, 1064);
    repeat (100) @(posedge clk);
    for (int i = 0; i < 3; i++) send(Owner, 1064);
    listed = 0;
    for (int waited = 0; waited < 1000 && listed != 4; waited++) begin
      @(posedge clk);
      listed = 0;
      foreach (mshr_list[m]) listed += mshr_list[m].size();
    end
    if (listed != 4) fail($sformatf("%0d of 4 packets on MSHR lists", listed));

    // Hold the output so the fill waits in the read stage, and let the lock in right behind it
    $display("hold the cache output until the fill waits, then lock SA 1064");
    stall_out = 1'b1;
    for (int i = 0; i < 3; i++) send(40, 5000 + i, ACTION_BYPASS);
    repeat (2500) @(posedge clk);
    fork
      command(CACHE_OP_LOCK, Owner, 1064, '0, status, slot);
      begin
        repeat (50) @(posedge clk);
        stall_out = 1'b0;
      end
    join
    if (status != STATUS_OK) fail($sformatf("owner's lock gives %s", status.name()));
    if (end_grants != 0) fail($sformatf("%0d locks granted at a leader's end", end_grants));
    $display("the lock waited %0d cycles for the leader's end", lock_waits);
    if (lock_waits == 0) fail("the lock never waited for the ending leader");

    $display("packets of both tenants meet the lock, then the owner unlocks");
    for (int i = 0; i < 2; i++) begin
      send(Owner, 1064);
      send(Foreign, 1064);
    end
    repeat (300) @(posedge clk);
    command(CACHE_OP_UNLOCK, Owner, 1064, '0, status, slot);
    wait_quiet(20000);
    if (read_count[1064] != 1) fail($sformatf("SA 1064 read %0d times", read_count[1064]));
    check_outcomes(Owner, 5, 0, 0);
    check_outcomes(Foreign, 0, 3, 0);
    check_mshrs_free();
  endtask

  // Every list of an unusable record is dropped under SA_INVALID, and the line goes
  task automatic test_follow_invalid_record();
    shared_setup();
    put_record(1065, Owner, Epoch, 1'b0);
    $display("both tenants send in both directions during the fill of invalid SA 1065");
    send_during_fill(Foreign, 1065, '{Owner, Owner, Foreign, Owner, Foreign},
                     '{DIR_OUT, DIR_IN, DIR_IN, DIR_OUT, DIR_OUT});
    check_outcomes(Owner, 0, 0, 3);
    check_outcomes(Foreign, 0, 0, 3);
    $display("the next packet reads the SA again");
    send(Owner, 1065);
    wait_quiet(20000);
    if (read_count[1065] != 2) fail($sformatf("SA 1065 read %0d times", read_count[1065]));
    check_outcomes(Owner, 0, 0, 4);
    check_mshrs_free();
  endtask

  // A stream of another tenant's packets meets a command lock as it ends. The lock's leader must
  // still end, so the owner's next command is served while the stream goes on.
  task automatic test_ending_leader_stream();
    localparam int Sa = 1066;
    localparam int Stream = 3000;
    cmd_status_e status;
    slot_t slot;
    logic streaming;
    longint asked;
    shared_setup();
    put_record(Sa, Owner);
    latency_min = 300;
    latency_max = 300;
    command(CACHE_OP_LOCK, Owner, Sa, '0, status, slot);
    if (status != STATUS_OK) fail($sformatf("owner's lock gives %s", status.name()));

    $display("tenant %0d sends %0d packets back to back on SA %0d while the owner unlocks and locks again",
             Foreign, Stream, Sa);
    streaming = 1'b1;
    fork
      begin
        for (int i = 0; i < Stream; i++) begin
          send(Foreign, Sa);
          @(posedge clk);
        end
        while (send_q.size() != 0) @(posedge clk);
        streaming = 1'b0;
      end
      begin
        repeat (100) @(posedge clk);
        command(CACHE_OP_UNLOCK, Owner, Sa, '0, status, slot);
        repeat (20) @(posedge clk);
        asked = cycle;
        command(CACHE_OP_LOCK, Owner, Sa, '0, status, slot);
        $display("second lock granted after %0d cycles, stream %s", cycle - asked,
                 streaming ? "still running" : "over");
        if (status != STATUS_OK) fail($sformatf("owner's second lock gives %s", status.name()));
        if (!streaming || cycle - asked > 1000)
          fail($sformatf("second lock waited %0d cycles for the stream", cycle - asked));
        command(CACHE_OP_UNLOCK, Owner, Sa, '0, status, slot);
      end
    join
    wait_quiet(50000);
    if (read_count[Sa] != 1) fail($sformatf("SA %0d read %0d times", Sa, read_count[Sa]));
    check_outcomes(Foreign, 0, Stream, 0);
    check_outcomes(Owner, 0, 0, 0);
    check_mshrs_free();
  endtask

  // A non-owner's fill of an outbound SA writes the owner's lease, and the eviction that follows
  // writes the unused sequence number back, so the owner's next fill leases from the same number
  task automatic test_foreign_fill_no_seq_gap();
    localparam int Sa = 1067;
    logic [63:0] start;
    lease_list_t leases;
    require_sequencing_unit();
    shared_setup();
    put_record(Sa, Owner);
    start = host[Sa][8*LeaseOffset+:64];

    $display("tenant %0d fills outbound SA %0d of tenant %0d, then the owner's line is flushed",
             Foreign, Sa, Owner);
    send(Foreign, Sa);
    wait_quiet(20000);
    wait_leases();
    flush_tenant(Owner);
    wait_quiet(20000);
    if (!write_count.exists(Sa) || write_count[Sa] != 1)
      fail($sformatf("SA %0d written back %0d times, expected once", Sa,
                     write_count.exists(Sa) ? write_count[Sa] : 0));

    $display("the owner sends on SA %0d, whose record must still start at %0d", Sa, start);
    for (int i = 0; i < 3; i++) send(Owner, Sa);
    wait_quiet(20000);
    if (read_count[Sa] != 2) fail($sformatf("SA %0d read %0d times", Sa, read_count[Sa]));
    leases.push_back(start + 64'(LeaseLength));
    leases.push_back(start + 64'(LeaseLength));
    expect_leases(Sa, leases);
    check_outcomes(Owner, 3, 0, 0);
    check_outcomes(Foreign, 0, 1, 0);
    check_mshrs_free();
  endtask

  // Tenants without ways of their own fill shared SAs into overflow lines, under locks of the
  // non-owner and of the owner with packets of both waiting on them. Every overflow line must be
  // freed once the traffic has drained, and every command must be taken.
  task automatic test_overflow_foreign_commands();
    localparam int Rounds = 60;
    shared_setup();
    set_tenant(Foreign, 4, 0);
    set_tenant(Owner, 4, 0);
    latency_min = 100;
    latency_max = 600;
    for (int k = 0; k < 6; k++) put_record(1070 + k, Owner);

    $display("%0d rounds of locks and packets of tenants %0d and %0d on overflow lines", Rounds,
             Foreign, Owner);
    for (int r = 0; r < Rounds; r++) begin
      cmd_status_e status;
      slot_t slot;
      int sa;
      int tenant;
      longint asked;
      sa = 1070 + $urandom_range(5, 0);
      tenant = $urandom_range(3, 0) == 0 ? Owner : Foreign;
      asked = cycle;
      fork
        command(CACHE_OP_LOCK, tenant, sa, '0, status, slot);
        begin
          repeat ($urandom_range(60, 0)) @(posedge clk);
          for (int i = 0; i < 4; i++) begin
            send($urandom_range(1, 0) ? Owner : Foreign, sa, ACTION_APPLY,
                 dir_e'($urandom_range(1, 0)));
            repeat ($urandom_range(10, 0)) @(posedge clk);
          end
        end
      join
      if (status != (tenant == Owner ? STATUS_OK : STATUS_OWNERSHIP))
        fail($sformatf("lock of SA %0d by tenant %0d gives %s", sa, tenant, status.name()));
      if (status == STATUS_OK && slot < SLOT_W'(CACHE_LINES))
        fail($sformatf("lock of SA %0d granted set line %0d", sa, slot));
      repeat ($urandom_range(200, 10)) @(posedge clk);
      command(CACHE_OP_UNLOCK, tenant, sa, '0, status, slot);
      if (cycle - asked > 20000)
        fail($sformatf("round %0d took %0d cycles", r, cycle - asked));
      repeat ($urandom_range(100, 0)) @(posedge clk);
    end
    wait_quiet(50000);
    repeat (500) @(posedge clk);
    $display("%0d lists started beside a leader", followers_started);
    if (followers_started == 0) fail("no list was started beside a leader");
    if (tb_mcx_sa_cache.dut.overflow_busy != '0)
      fail($sformatf("overflow lines %08h still held after the traffic",
                     tb_mcx_sa_cache.dut.overflow_busy));
    check_mshrs_free();
  endtask

  // A fill that fails under followers keeps its line locked until the leader's end, so every list
  // of both tenants is dropped under SA_INVALID, and the next packet reads the SA again
  task automatic test_follow_fill_error();
    localparam int Sa = 1068;
    shared_setup();
    check_outcome = 1'b0;
    put_record(Sa, Owner);
    fill_errors[Sa] = 1;
    hold_tenant[Owner] = 1'b1;
    hold_tenant[Foreign] = 1'b1;
    latency_min = 1500;
    latency_max = 1500;
    $display("tenant %0d starts a fill of SA %0d that fails, both tenants follow in both directions",
             Foreign, Sa);
    send(Foreign, Sa);
    repeat (200) @(posedge clk);
    send(Owner, Sa);
    send(Owner, Sa, ACTION_APPLY, DIR_IN);
    send(Foreign, Sa, ACTION_APPLY, DIR_IN);
    send(Owner, Sa);
    repeat (4000) @(posedge clk);
    check_held_queue(Owner, 3, 1'b1);
    check_held_queue(Foreign, 2, 1'b1);
    expect_events(MEM_ACCESS_FILL, Sa, Foreign, 1);
    if (record_fills.exists(Sa)) fail("failed fill wrote the sequence and statistics fields");
    hold_tenant[Owner] = 1'b0;
    hold_tenant[Foreign] = 1'b0;
    wait_quiet(20000);
    check_mshrs_free();

    $display("the owner's next packets read SA %0d again and apply", Sa);
    check_outcome = 1'b1;
    for (int i = 0; i < 2; i++) send(Owner, Sa);
    wait_quiet(20000);
    if (read_count[Sa] != 2) fail($sformatf("SA %0d read %0d times", Sa, read_count[Sa]));
    check_outcomes(Owner, 2, 0, 0);
    check_mshrs_free();
  endtask

  // SA_UPDATE of an inbound SA while the owner's inbound packets wait beside the lock: the drain
  // must wait until they have committed under the old context
  task automatic test_update_inbound_followers();
    localparam int Sa = 1069;
    cmd_status_e status;
    slot_t slot;
    shared_setup();
    put_record(Sa, Owner);
    host[Sa][8*2+0] = 1'b1;
    expect_record[Sa] = host[Sa];
    latency_min = 300;
    latency_max = 300;
    hold_tenant[Owner] = 1'b1;
    $display("the owner locks inbound SA %0d, then both tenants send inbound packets on it", Sa);
    command(CACHE_OP_LOCK, Owner, Sa, '0, status, slot);
    if (status != STATUS_OK) fail($sformatf("owner's lock gives %s", status.name()));
    for (int i = 0; i < 3; i++) begin
      send(Owner, Sa, ACTION_APPLY, DIR_IN);
      send(Foreign, Sa, ACTION_APPLY, DIR_IN);
    end
    repeat (200) @(posedge clk);
    command(CACHE_OP_UPDATE, Owner, Sa, last_ctx, status, slot);
    command(CACHE_OP_UNLOCK, Owner, Sa, '0, status, slot);
    fork
      begin
        command(CACHE_OP_DRAIN, Owner, Sa, '0, status, slot);
        if (status != STATUS_OK) fail($sformatf("drain gives %s", status.name()));
        if (outcome_count[Owner][0] != 3 || unpins.size() != 0 || ctx_waits.size() != 0)
          fail($sformatf("drain finished with %0d of 3 old packets dispatched, %0d not unpinned",
                         outcome_count[Owner][0], unpins.size() + ctx_waits.size()));
      end
      begin
        repeat (300) @(posedge clk);
        $display("releasing the owner's old-version packets");
        hold_tenant[Owner] = 1'b0;
      end
    join
    wait_quiet(20000);
    check_outcomes(Owner, 3, 0, 0);
    check_outcomes(Foreign, 0, 3, 0);
    check_mshrs_free();
  endtask

  // Four tenants with overlapping ranges share twelve SAs of two sets on slow memory, with
  // evictions and STATS_READ locks of owners and non-owners
  task automatic test_shared_sa_stress();
    localparam int Tenants = 4;
    localparam int Packets = 1500;
    int sas[$];
    int owner_of[int];
    logic sending;
    order_by_owner = 1'b1;
    check_outcome = 1'b1;
    set_way_limit = (CACHE_WAY_W + 1)'(2);
    latency_min = 300;
    latency_max = 2000;
    write_latency_min = 200;
    write_latency_max = 1500;
    for (int t = 0; t < Tenants; t++) set_tenant(30 + t, 4, 6);
    for (int k = 0; k < 6; k++) begin
      sas.push_back(1100 + CACHE_SETS * k);
      sas.push_back(1101 + CACHE_SETS * k);
    end
    foreach (sas[i]) begin
      owner_of[sas[i]] = 30 + i % Tenants;
      put_record(sas[i], owner_of[sas[i]], Epoch, i != 5);
    end

    $display("%0d packets of %0d tenants on %0d shared SAs", Packets, Tenants, sas.size());
    sending = 1'b1;
    fork
      begin
        for (int i = 0; i < Packets; i++) begin
          send(30 + $urandom_range(Tenants - 1, 0), sas[$urandom_range(sas.size() - 1, 0)],
               ACTION_APPLY, dir_e'($urandom_range(1, 0)));
          repeat ($urandom_range(12, 1)) @(posedge clk);
        end
        sending = 1'b0;
      end
      begin
        while (sending) begin
          cmd_status_e status;
          slot_t slot;
          int sa;
          int tenant;
          sa = sas[$urandom_range(sas.size() - 1, 0)];
          tenant = 30 + $urandom_range(Tenants - 1, 0);
          command(CACHE_OP_LOCK, tenant, sa, '0, status, slot);
          if (status != (record_drop(sa, tenant) == DROP_NONE ? STATUS_OK :
                         record_drop(sa, tenant) == DROP_OWNERSHIP ? STATUS_OWNERSHIP :
                         STATUS_NO_SA))
            fail($sformatf("lock of SA %0d by tenant %0d gives %s", sa, tenant, status.name()));
          repeat ($urandom_range(200, 20)) @(posedge clk);
          command(CACHE_OP_UNLOCK, tenant, sa, '0, status, slot);
          repeat ($urandom_range(800, 200)) @(posedge clk);
        end
      end
    join
    wait_quiet(200000);
    $display("%0d lists started beside a leader", followers_started);
    if (followers_started == 0) fail("no list was started beside a leader");
    for (int t = 0; t < Tenants; t++) begin
      $display("tenant %0d: %0d applied, %0d dropped under OWNERSHIP, %0d under SA_INVALID", 30 + t,
               outcome_count[30+t][0], outcome_count[30+t][1], outcome_count[30+t][2]);
      if (outcome_count[30+t][0] == 0 || outcome_count[30+t][1] == 0)
        fail($sformatf("tenant %0d saw no packet applied or none dropped under OWNERSHIP", 30 + t));
    end
    check_mshrs_free();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "cache_merge_and_order";
    rst_n = 1'b0;
    ctx_epoch = Epoch;
    seq_lease = LeaseLength;
    cold_time = 24'd65536;
    set_way_limit = 4'd4;
    hold_tenant = '0;
    cycle = 0;
    errors = 0;
    sent_total = 0;
    seen_total = 0;
    unpinned_total = 0;
    dropped_splices = 0;
    tenant_cfg.valid = 1'b0;
    cmd.req_valid = 1'b0;
    cmd.req_refuse_blocked = 1'b0;
    if ($test$plusargs("short_latency")) begin
      latency_min = 20;
      latency_max = 200;
      write_latency_min = 20;
      write_latency_max = 200;
    end
    for (int s = 0; s < SLOTS; s++) begin
      field_seq[s] = '0;
      field_window[s] = '0;
      field_life[s] = '0;
      field_stats[s] = '0;
      field_lease_expired[s] = 1'b0;
    end
    reset_engine();
    $display("running %s", test_name);
    case (test_name)
      "cache_merge_and_order": test_merge_and_order();
      "cache_writeback": test_writeback();
      "cache_wrong_epoch": test_wrong_epoch();
      "cache_unusable_record": test_unusable_record();
      "cache_unusable_parked": test_unusable_parked();
      "cache_pinned_set_add": test_pinned_set_add();
      "cache_update_drain": test_update_drain();
      "cache_occupancy_cap": test_occupancy_cap();
      "cache_reset_mid_traffic": test_reset_mid_traffic();
      "cache_set_way_limit": test_set_way_limit();
      "cache_same_set_back_to_back": test_same_set_back_to_back();
      "cache_miss_overlap": test_miss_overlap();
      "cache_lock_overflow_line": test_lock_overflow_line();
      "cache_miss_storm": test_miss_storm();
      "cache_fill_error": test_fill_error();
      "cache_fill_error_command": test_fill_error_command();
      "cache_writeback_error": test_writeback_error();
      "cache_flush_isolation": test_flush_isolation();
      "cache_overflow_cap": test_overflow_cap();
      "cache_overflow_shared": test_overflow_shared();
      "cache_blocked_miss": test_blocked_miss();
      "cache_blocked_inflight": test_blocked_inflight();
      "cache_blocked_commands": test_blocked_commands();
      "cache_blocked_reset": test_blocked_reset();
      "cache_lease_expired_kept": test_lease_expired_kept();
      "cache_wb_after_renewal_error": test_wb_after_renewal_error();
      "cache_lease_inbound": test_lease_inbound();
      "cache_lease_add_over_invalid": test_lease_add_over_invalid();
      "cache_lease_unusable": test_lease_unusable();
      "cache_lease_outbound": test_lease_outbound();
      "cache_owner_after_foreign": test_owner_after_foreign();
      "cache_owner_merges_foreign_fill": test_owner_merges_foreign_fill();
      "cache_foreign_merges_owner_fill": test_foreign_merges_owner_fill();
      "cache_follow_command_lock": test_follow_command_lock();
      "cache_lock_waits_ending_leader": test_lock_waits_ending_leader();
      "cache_follow_invalid_record": test_follow_invalid_record();
      "cache_shared_sa_stress": test_shared_sa_stress();
      "cache_ending_leader_stream": test_ending_leader_stream();
      "cache_foreign_fill_no_seq_gap": test_foreign_fill_no_seq_gap();
      "cache_overflow_foreign_commands": test_overflow_foreign_commands();
      "cache_follow_fill_error": test_follow_fill_error();
      "cache_update_inbound_followers": test_update_inbound_followers();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (seen_total != sent_total)
      fail($sformatf("%0d of %0d packets dispatched", seen_total, sent_total));
    foreach (mshr_list[m]) if (mshr_list[m].size() != 0) fail($sformatf("MSHR list %0d left", m));
    foreach (pending[t]) if (pending[t].size() != 0) fail($sformatf("pending list %0d left", t));
    foreach (seen_events[i]) begin
      fail($sformatf(
           "unexpected %s event on SA %0d", seen_events[i].access.name(), seen_events[i].sa));
    end
    foreach (lease_log[i]) begin
      fail($sformatf("unexpected lease of %0d to SA %0d", lease_log[i].value, lease_log[i].sa));
    end

    // Count every accepted packet exactly once as looked up, whatever list it waited on
    for (int t = 0; t < TENANTS; t++) begin
      if (looked_up_count[t][DIR_OUT] != 16'(accepted[t][DIR_OUT]) ||
          looked_up_count[t][DIR_IN] != 16'(accepted[t][DIR_IN]))
        fail($sformatf(
             "tenant %0d looked-up counts %0d and %0d after %0d and %0d lookups",
             t,
             looked_up_count[t][DIR_OUT],
             looked_up_count[t][DIR_IN],
             accepted[t][DIR_OUT],
             accepted[t][DIR_IN]
             ));
    end
    begin
      int read_total;
      int write_total;
      read_total  = 0;
      write_total = 0;
      foreach (read_count[a]) read_total += read_count[a];
      foreach (write_count[a]) write_total += write_count[a];
      $display("%0d packets, %0d fills, %0d write-backs, %0d fill beats interleaved", sent_total,
               read_total, write_total, interleaved);
      if (test_name == "cache_writeback" && write_total == 0) fail("no write-back happened");
      if (test_name inside {"cache_merge_and_order", "cache_writeback", "cache_reset_mid_traffic"} &&
          interleaved == 0)
        fail("no fill beats were interleaved");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
