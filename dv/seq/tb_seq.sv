// Sequencing unit testbench

module tb;

  import mcx_pkg::*;

  localparam int unsigned OUT_SLOTS = 4;
  localparam int unsigned IN_SLOTS = 4;
  localparam int CHECK_DRAIN = 12;
  localparam logic [AXI_ADDR_W-1:0] CtxBase = 64'h0000_0040_0000_0000;
  // The lease is one beat at record offset 448 with the strobes of bytes 56 to 63
  localparam int LeaseBeatOffset = 448;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string test_name;
  longint watchdog = 200000;
  logic [31:0] lease_length = 32'd65536;

  always #1 clk = !clk;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Design
  mcx_seq_dispatch_if disp ();
  mcx_seq_commit_if com ();
  mcx_slot_fill_if fil ();
  mcx_slot_wb_if wbi ();
  mcx_mem_wr_if mem ();
  mcx_expire_if expire ();
  mcx_event_if events ();

  logic count_window;
  logic count_seq_read;
  logic count_seq_write;

  mcx_seq_replay dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_base(CtxBase),
      .seq_lease(lease_length),
      .dispatch(disp),
      .commit(com),
      .fill(fil),
      .wb(wbi),
      .lease_mem(mem),
      .expire(expire),
      .events(events),
      .count_window(count_window),
      .count_seq_read(count_seq_read),
      .count_seq_write(count_seq_write)
  );

  task automatic fail(input string message);
    errors++;
    $display("%0d: ERROR %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Host memory: lease writes, answered in order after a random delay

  typedef struct {
    int     sa;
    seq_t   value;
    longint due;
    logic   error;
  } lease_wr_t;

  lease_wr_t lease_open[$];
  seq_t lease_confirmed[int];
  int lease_writes = 0;
  int hold_responses = 0;
  int mem_latency_max = 40;
  int mem_latency_min = 2;
  int mem_ready_pct = 70;
  logic have_addr = 1'b0;
  logic [AXI_ADDR_W-1:0] write_addr;

  // A renewal of outs[0] that the model says is due waits only for room, never behind a later fill.
  // Fills taken while it is due are late, and none of their lease writes may reach memory first.
  logic renewal_check = 1'b0;
  logic victim_pending = 1'b0;
  logic victim_due = 1'b0;
  bit late_fill[int];
  int renewals_due = 0;
  int renewals_due_full = 0;
  int renewals_written = 0;
  longint victim_due_cycle = 0;
  longint renewal_wait_max = 0;

  // Fills may take all but the places kept for renewals, and one for the push in flight
  localparam int FillPlaces = mcx_seq_pkg::LEASE_DEPTH - mcx_seq_pkg::RENEWAL_RESERVE - 2;

  // Error responses: on the first lease write of an SA after its fill, or on later ones
  int error_first_pct = 0;
  int error_renew_pct = 0;
  int writes_since_fill[int];
  bit failed_sa[int];
  int lease_errors = 0;
  int restores = 0;

  // Outbound slots whose next fill carries the lease-error expiry, by index in outs
  bit fill_expired[int];

  typedef struct {
    int    sa;
    slot_t slot;
  } lease_error_t;

  lease_error_t expire_exp[$];
  lease_error_t event_exp [$];

  function automatic tenant_t tenant_of(input int sa);
    return tenant_t'(sa * 7 + 3);
  endfunction

  function automatic slot_t slot_of(input int sa);
    foreach (outs[o]) if (outs[o].sa == sa) return outs[o].slot;
    return '1;
  endfunction

  function automatic logic draw_error(input int sa);
    int pct;
    pct = !writes_since_fill.exists(sa) || writes_since_fill[sa] == 0 ? error_first_pct :
        error_renew_pct;
    return $urandom_range(99) < pct;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem.req_ready <= 1'b0;
      mem.data_ready <= 1'b0;
      mem.done_valid <= 1'b0;
      mem.done_error <= 1'b0;
      have_addr <= 1'b0;
      lease_open.delete();
    end else begin
      mem.req_ready  <= $urandom_range(99) < mem_ready_pct;
      mem.data_ready <= $urandom_range(99) < mem_ready_pct;
      mem.done_valid <= 1'b0;
      if (fil.seq_valid && fil.seq_ready) begin
        if (renewal_check && victim_due && fil.dir == DIR_OUT) late_fill[int'(fil.sa)] = 1;
        writes_since_fill.delete(int'(fil.sa));
        failed_sa.delete(int'(fil.sa));

        // A record expired on a lease error stays expired, raises one expiry and leases nothing
        if (fil.lease_expired && fil.dir == DIR_OUT) begin
          failed_sa[int'(fil.sa)] = 1;
          expire_exp.push_back('{int'(fil.sa), fil.slot});
          restores++;
        end
      end
      if (mem.req_valid && mem.req_ready) begin
        if (have_addr) fail("second lease address before its data");
        if (mem.req_beats != 1) fail($sformatf("lease write of %0d beats", mem.req_beats));
        if ((mem.req_addr - CtxBase) % CTX_RECORD_BYTES != LeaseBeatOffset)
          fail($sformatf("lease write at 0x%0h", mem.req_addr));
        write_addr <= mem.req_addr;
        have_addr  <= 1'b1;
      end
      if (mem.data_valid && mem.data_ready) begin
        if (!have_addr) fail("lease data before its address");
        if (mem.data_strb != 64'hff00_0000_0000_0000) fail("lease strobe wrong");
        if (!mem.data_last) fail("lease beat without last");
        begin
          automatic int sa = int'((write_addr - CtxBase) >> 10);
          if (failed_sa.exists(sa)) fail($sformatf("lease write for SA %0d after its error", sa));
          if (renewal_check && victim_due) begin
            if (sa == outs[0].sa) begin
              victim_due = 1'b0;
              renewals_written++;
              if (cycle - victim_due_cycle > renewal_wait_max)
                renewal_wait_max = cycle - victim_due_cycle;
            end else if (late_fill.exists(sa)) begin
              fail($sformatf(
                   "fill lease of SA %0d written ahead of the renewal of SA %0d", sa, outs[0].sa));
            end
          end
          lease_open.push_back('{sa, mem.data[511:448],
                               cycle + $urandom_range(mem_latency_max, mem_latency_min),
                               draw_error(sa)});
          writes_since_fill[sa] = writes_since_fill.exists(sa) ? writes_since_fill[sa] + 1 : 1;
        end
        lease_writes++;
        have_addr <= 1'b0;
      end
      if (hold_responses == 0 && lease_open.size() != 0 && lease_open[0].due <= cycle) begin
        mem.done_valid <= 1'b1;
        mem.done_error <= lease_open[0].error;
        if (lease_open[0].error) begin
          // Only an acknowledged lease may be used, so the confirmed end stays
          failed_sa[lease_open[0].sa] = 1;
          expire_exp.push_back('{lease_open[0].sa, slot_of(lease_open[0].sa)});
          event_exp.push_back('{lease_open[0].sa, slot_of(lease_open[0].sa)});
          lease_errors++;
        end else begin
          lease_confirmed[lease_open[0].sa] = lease_open[0].value;
        end
        if (renewal_check && lease_open[0].sa == outs[0].sa) victim_pending = 1'b0;
        void'(lease_open.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reference model of the slots

  typedef struct {
    slot_t slot;
    int    sa;
    logic  esn;
    seq_t  next;
    int    issued;
    int    waits;
  } out_slot_t;

  typedef struct {
    slot_t slot;
    logic  esn;
    int    window;
    seq_t  top;
    bit    accepted[seq_t];
  } in_slot_t;

  out_slot_t outs[OUT_SLOTS];
  in_slot_t ins[IN_SLOTS];
  in_slot_t ins_seen[IN_SLOTS];
  bit ever_accepted[IN_SLOTS][seq_t];

  function automatic logic replay_of(input in_slot_t state, input seq_t seq);
    if (seq == 0) return 1'b1;
    if (state.top >= seq && state.top - seq >= seq_t'(state.window)) return 1'b1;
    return seq <= state.top && state.accepted.exists(seq);
  endfunction

  // High half per RFC 4303 Appendix A; returns 1 in negative when the guess falls below zero
  function automatic seq_t infer(input in_slot_t state, input logic [31:0] low,
                                 output bit negative);
    logic [31:0] th;
    logic [31:0] tl;
    logic [31:0] w;
    logic [31:0] sh;
    th = state.top[63:32];
    tl = state.top[31:0];
    w = state.window;
    negative = 0;
    if (!state.esn) return {32'd0, low};
    if (tl >= w - 1) begin
      sh = low >= tl - w + 1 ? th : th + 1;
    end else begin
      if (low >= tl - w + 1) begin
        negative = th == 0;
        sh = th - 1;
      end else begin
        sh = th;
      end
    end
    return {sh, low};
  endfunction

  function automatic void accept_into(ref in_slot_t state, input seq_t seq);
    if (seq > state.top) state.top = seq;
    state.accepted[seq] = 1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Fill and write-back, as the cache drives them

  task automatic fill_slot(input slot_t slot, input int sa, input dir_e dir, input seq_t seq,
                           input replay_window_t window, input logic expired = 1'b0);
    @(negedge clk);
    fil.seq_valid = 1'b1;
    fil.lease_expired = expired;
    fil.slot = slot;
    fil.sa = sa_t'(sa);
    fil.tenant = tenant_of(sa);
    fil.dir = dir;
    fil.from_record = 1'b1;
    fil.seq = seq;
    fil.window = window;
    do @(posedge clk); while (!fil.seq_ready);
    @(negedge clk);
    fil.seq_valid = 1'b0;
  endtask

  task automatic check_wb(input slot_t slot, input seq_t seq, input logic check_seq,
                          input in_slot_t state, input logic check_window,
                          input logic expired = 1'b0);
    replay_window_t window;
    @(negedge clk);
    wbi.seq_req_valid = 1'b1;
    wbi.req_slot = slot;
    do @(posedge clk); while (!wbi.seq_req_ready);
    @(negedge clk);
    wbi.seq_req_valid = 1'b0;
    while (!wbi.seq_resp_valid) @(negedge clk);
    window = wbi.window;
    if (wbi.lease_expired !== expired)
      fail($sformatf(
           "write-back of slot %0d: lease expiry %0b, model %0b", slot, wbi.lease_expired, expired
           ));
    if (check_seq && wbi.seq != seq)
      fail($sformatf("write-back of slot %0d: next %0d, model %0d", slot, wbi.seq, seq));
    if (check_window) begin
      if (window.top != state.top)
        fail($sformatf("write-back of slot %0d: top %0h, model %0h", slot, window.top, state.top));
      for (int k = 0; k < WINDOW_MAX && seq_t'(k) <= state.top; k++) begin
        seq_t n = state.top - seq_t'(k);
        if (window.bitmap[n[9:0]] != state.accepted.exists(n))
          fail($sformatf("write-back of slot %0d: bit of %0h is %0b", slot, n, window.bitmap[n[9:0]]
               ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Dispatch: outbound read, decide, take one cycle later; inbound pre-check

  typedef struct {
    logic  valid;
    slot_t slot;
    seq_t  next;
  } take_t;

  take_t take_now;
  take_t take_last;
  take_t take_prev;
  int out_pick = -1;
  int out_pick_q = -1;
  longint overflows = 0;
  logic check_pending[$];

  typedef struct {
    int   index;
    seq_t seq;
    logic replay;
  } check_exp_t;

  check_exp_t check_exp[$];
  int checks_done = 0;
  int in_replays = 0;

  // Commit side
  typedef struct {
    int   index;
    seq_t seq;
    logic update;
    logic replay;
  } commit_exp_t;

  commit_exp_t commit_exp[$];
  commit_exp_t commit_req;
  logic commit_busy = 1'b0;
  int commits_done = 0;
  int commit_dups = 0;

  // Access counts, from the unit and from the model
  longint window_counted = 0;
  longint seq_read_counted = 0;
  longint seq_write_counted = 0;
  longint window_expected = 0;
  longint seq_read_expected = 0;
  longint seq_write_expected = 0;

  logic directed = 1'b0;
  int out_rate = 40;
  int in_rate = 30;
  int commit_rate = 50;
  logic traffic = 1'b0;
  logic same_slot = 1'b0;
  logic trace = 1'b0;

  // Drive the next cycle's requests at the falling edge
  always @(negedge clk) begin
    if (directed) begin
      // Requests come from the directed stream
    end else if (!rst_n || !traffic) begin
      disp.req_valid = 1'b0;
      com.req_valid = 1'b0;
      out_pick = -1;
    end else begin
      // Keep an inbound request until taken
      if (!(disp.req_valid && disp.req_dir == DIR_IN)) begin
        disp.req_valid = 1'b0;
        out_pick = -1;
        if ($urandom_range(99) < out_rate) begin
          out_pick = same_slot ? 0 : $urandom_range(OUT_SLOTS - 1);
          disp.req_valid = 1'b1;
          disp.req_dir = DIR_OUT;
          disp.req_slot = outs[out_pick].slot;
          disp.req_esn = outs[out_pick].esn;
        end else if ($urandom_range(99) < in_rate) begin
          automatic int   i = same_slot ? 0 : $urandom_range(IN_SLOTS - 1);
          automatic seq_t guess;
          guess = ins[i].top - seq_t'($urandom_range(ins[i].window + 8)) +
              seq_t'($urandom_range(6));
          disp.req_valid = 1'b1;
          disp.req_dir = DIR_IN;
          disp.req_slot = ins[i].slot;
          disp.req_esn = ins[i].esn;
          disp.req_window = WINDOW_SIZE_W'(ins[i].window);
          disp.req_seq_low = guess[31:0];
          disp.req_seq_low = $urandom_range(9) == 0 ? $urandom : disp.req_seq_low;
          check_pending.push_back(1'b1);
          out_pick = -1 - i;
        end
      end
      if (!com.req_valid && $urandom_range(99) < commit_rate) begin
        automatic int   i = same_slot ? 0 : $urandom_range(IN_SLOTS - 1);
        automatic seq_t s;
        if (ins[i].accepted.size() != 0 && $urandom_range(3) == 0) begin
          void'(ins[i].accepted.first(s));
          repeat ($urandom_range(ins[i].accepted.size() - 1)) void'(ins[i].accepted.next(s));
        end else begin
          s = ins[i].top - seq_t'($urandom_range(ins[i].window + 4)) + seq_t'($urandom_range(40));
        end
        com.req_valid = 1'b1;
        com.req_slot = ins[i].slot;
        com.req_seq = s;
        com.req_window = WINDOW_SIZE_W'(ins[i].window);
        com.req_update = $urandom_range(9) != 0;
        commit_req = '{i, s, com.req_update, 1'b0};
      end
    end
    disp.take_valid = take_now.valid;
    disp.take_slot  = take_now.slot;
    disp.take_next  = take_now.next;
  end

  // Sample at the rising edge
  int check_index_q[$];

  always @(posedge clk) begin
    if (rst_n) begin
      take_prev = take_last;
      take_last = take_now;
      take_now.valid = 1'b0;

      // Outbound answer for last cycle's read: forward the takes the read could not see
      if (out_pick_q >= 0) begin
        automatic int   o = out_pick_q;
        automatic seq_t now;
        now = disp.resp_seq;
        if (take_prev.valid && take_prev.slot == outs[o].slot) now = take_prev.next;
        if (take_last.valid && take_last.slot == outs[o].slot) now = take_last.next;

        // A read that finds half of the confirmed lease or less left makes a renewal due
        if (renewal_check && o == 0 && !victim_pending && lease_confirmed.exists(
                outs[0].sa
            ) && lease_confirmed[outs[0].sa] != 0 &&
                lease_confirmed[outs[0].sa] - outs[0].next <= seq_t'(lease_length / 2)) begin
          victim_pending = 1'b1;
          victim_due = 1'b1;
          victim_due_cycle = cycle;
          late_fill.delete();
          renewals_due++;
          if (lease_open.size() >= FillPlaces) renewals_due_full++;
        end
        if (outs[o].esn ? now == 0 : now[63:32] != 0) begin
          overflows++;
          if (!(outs[o].esn ? outs[o].next == 0 : outs[o].next[63:32] != 0))
            fail($sformatf(
                 "slot %0d reads %0h as spent, model next %0h", outs[o].slot, now, outs[o].next));
        end else if (now != outs[o].next) begin
          fail($sformatf("slot %0d reads next %0h, model %0h", outs[o].slot, now, outs[o].next));
        end else if (now == disp.resp_lease_end) begin
          outs[o].waits++;
        end else begin
          // Safety: the number is below the lease that host memory has confirmed
          if (!lease_confirmed.exists(
                  outs[o].sa
              ) || lease_confirmed[outs[o].sa] == 0 ? 0 : now >= lease_confirmed[outs[o].sa])
            fail($sformatf("slot %0d issues %0h beyond the confirmed lease", outs[o].slot, now));
          if (!lease_confirmed.exists(outs[o].sa))
            fail($sformatf("slot %0d issues %0h before any lease response", outs[o].slot, now));
          outs[o].next = now + 1;
          outs[o].issued++;
          take_now = '{1'b1, outs[o].slot, now + 1};
        end
      end
      out_pick_q = -1;
      if (disp.req_valid && disp.req_ready && disp.req_dir == DIR_OUT) out_pick_q = out_pick;

      // Pre-check accepted: expected from the commits answered in earlier cycles
      if (disp.req_valid && disp.req_ready && disp.req_dir == DIR_IN) begin
        automatic int   i = -1 - out_pick;
        automatic bit   negative;
        automatic seq_t s;
        s = infer(ins_seen[i], disp.req_seq_low, negative);
        check_exp.push_back('{i, s, negative || replay_of(ins_seen[i], s)});
      end
      if (disp.resp_valid) begin
        automatic check_exp_t e;
        if (check_exp.size() == 0) fail("pre-check answer with none expected");
        else begin
          e = check_exp.pop_front();
          if (disp.resp_check_seq != e.seq && !e.replay)
            fail($sformatf("pre-check infers %0h, model %0h", disp.resp_check_seq, e.seq));
          if (disp.resp_replay != e.replay)
            fail($sformatf(
                 "pre-check of %0h on slot %0d: replay %0b, model %0b",
                 e.seq,
                 ins[e.index].slot,
                 disp.resp_replay,
                 e.replay
                 ));
          in_replays += int'(e.replay);
          checks_done++;
        end
      end

      // Commit answers are compared in order, then become visible to later pre-checks
      if (com.resp_valid) begin
        automatic commit_exp_t e;
        if (commit_exp.size() == 0) fail("commit answer with none expected");
        else begin
          e = commit_exp.pop_front();
          if (com.resp_replay != e.replay)
            fail($sformatf(
                 "commit of %0h on slot %0d: replay %0b, model %0b",
                 e.seq,
                 ins[e.index].slot,
                 com.resp_replay,
                 e.replay
                 ));
          if (!com.resp_replay && e.update) begin
            if (ever_accepted[e.index].exists(e.seq))
              fail($sformatf("slot %0d accepts %0h twice", ins[e.index].slot, e.seq));
            ever_accepted[e.index][e.seq] = 1;
            accept_into(ins_seen[e.index], e.seq);
          end
          if (trace)
            $display(
                "%0d: commit slot %0d seq %0h update %0b replay %0b",
                cycle,
                ins[e.index].slot,
                e.seq,
                e.update,
                com.resp_replay
            );
          commit_dups += int'(e.replay);
          commits_done++;
        end
      end
      if (com.req_valid && com.req_ready) begin
        commit_req.replay = replay_of(ins[commit_req.index], commit_req.seq);
        if (!commit_req.replay && commit_req.update)
          accept_into(ins[commit_req.index], commit_req.seq);
        // A commit reads the window, and writes it when it is accepted
        window_expected += commit_req.replay || !commit_req.update ? 1 : 2;
        commit_exp.push_back(commit_req);
        com.req_valid <= 1'b0;
      end
      if (disp.req_valid && disp.req_ready && disp.req_dir == DIR_IN) disp.req_valid <= 1'b0;
    end else begin
      take_now.valid  = 1'b0;
      take_last.valid = 1'b0;
      take_prev.valid = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Expiry and MEM_ERROR events, one of each for every error response

  int event_ready_pct = 100;
  int expires_seen = 0;
  int events_seen = 0;

  always @(negedge clk) begin
    events.ready = rst_n && $urandom_range(99) < event_ready_pct;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      expire_exp.delete();
      event_exp.delete();
    end else begin
      if (expire.valid) begin
        if (expire_exp.size() == 0) begin
          fail($sformatf("expiry of slot %0d with no error response", expire.slot));
        end else begin
          if (expire.slot != expire_exp[0].slot)
            fail($sformatf("expiry of slot %0d, model %0d", expire.slot, expire_exp[0].slot));
          void'(expire_exp.pop_front());
        end
        expires_seen++;
      end
      if (events.valid && events.ready) begin
        if (event_exp.size() == 0) begin
          fail($sformatf("event for SA %0d with no error response", events.evt.sa));
        end else begin
          event_t want;
          want = '0;
          want.kind = EVT_MEM_ERROR;
          want.tenant = tenant_of(event_exp[0].sa);
          want.sa = sa_t'(event_exp[0].sa);
          want.access = MEM_ACCESS_LEASE;
          if (events.evt != want)
            fail($sformatf(
                 "event kind %0d SA %0d tenant %0d access %0d, model SA %0d tenant %0d",
                 events.evt.kind,
                 events.evt.sa,
                 events.evt.tenant,
                 events.evt.access,
                 want.sa,
                 want.tenant
                 ));
          void'(event_exp.pop_front());
        end
        events_seen++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Access counters against the accesses the model expects

  // Every fill writes both arrays and every write-back reads both. Commits are counted where the
  // model takes them.
  always @(posedge clk) begin
    if (!rst_n) begin
      window_counted = 0;
      seq_read_counted = 0;
      seq_write_counted = 0;
      window_expected = 0;
      seq_read_expected = 0;
      seq_write_expected = 0;
    end else begin
      window_counted += longint'(count_window);
      seq_read_counted += longint'(count_seq_read);
      seq_write_counted += longint'(count_seq_write);
      if (disp.req_valid && disp.req_ready) begin
        if (disp.req_dir == DIR_IN) window_expected++;
        else seq_read_expected++;
      end
      if (disp.take_valid) seq_write_expected++;
      if (fil.seq_valid && fil.seq_ready) begin
        window_expected++;
        seq_write_expected++;
      end
      if (wbi.seq_req_valid && wbi.seq_req_ready) begin
        window_expected++;
        seq_read_expected++;
      end
    end
  end

  // Longest pre-check wait on the window port
  int check_wait = 0;
  int check_wait_max = 0;

  always @(posedge clk) begin
    if (!rst_n || !(disp.req_valid && disp.req_dir == DIR_IN)) begin
      check_wait = 0;
    end else if (disp.req_ready) begin
      check_wait = 0;
    end else begin
      check_wait++;
      if (check_wait > check_wait_max) check_wait_max = check_wait;
    end
  end

  task automatic check_counts(input string phase);
    $display("%0d: %s: window %0d/%0d, sequence reads %0d/%0d, writes %0d/%0d (counted/model)",
             cycle, phase, window_counted, window_expected, seq_read_counted, seq_read_expected,
             seq_write_counted, seq_write_expected);
    if (window_counted != window_expected)
      fail($sformatf("%s: window access count differs", phase));
    if (seq_read_counted != seq_read_expected)
      fail($sformatf("%s: sequence read count differs", phase));
    if (seq_write_counted != seq_write_expected)
      fail($sformatf("%s: sequence write count differs", phase));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Set-up and tests

  task automatic reset_engine();
    rst_n = 1'b0;
    traffic = 1'b0;
    take_now = '{1'b0, '0, '0};
    take_last = take_now;
    take_prev = take_now;
    out_pick_q = -1;
    check_exp.delete();
    commit_exp.delete();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic fill_all(input seq_t out_start, input logic out_esn, input seq_t in_top,
                          input logic in_esn, input int window);
    replay_window_t empty;
    empty = '0;
    for (int o = 0; o < OUT_SLOTS; o++) begin
      outs[o] = '{slot_t'(o * 263 + 5), 100 + o, out_esn, out_start + seq_t'(o), 0, 0};
      lease_confirmed.delete(100 + o);
      fill_slot(outs[o].slot, outs[o].sa, DIR_OUT, outs[o].next, empty, fill_expired.exists(o));
    end
    for (int i = 0; i < IN_SLOTS; i++) begin
      replay_window_t record;
      ins[i].slot = slot_t'(i * 251 + 40);
      ins[i].esn = in_esn;
      ins[i].window = i == 0 ? window : (window >> i) < 32 ? 32 : window >> i;
      ins[i].top = in_top;
      ins[i].accepted.delete();
      ever_accepted[i].delete();
      // Mark a few numbers below the top as already seen
      record = '0;
      record.top = in_top;
      for (int k = 0; k < 5 && seq_t'(k * 3) < in_top; k++) begin
        seq_t n = in_top - seq_t'(k * 3);
        record.bitmap[n[9:0]] = 1'b1;
        ins[i].accepted[n] = 1;
        ever_accepted[i][n] = 1;
      end
      ins_seen[i] = ins[i];
      fill_slot(ins[i].slot, 200 + i, DIR_IN, '0, record);
    end
  endtask

  task automatic run_traffic(input int cycles);
    traffic = 1'b1;
    repeat (cycles) @(posedge clk);
    traffic = 1'b0;
    repeat (CHECK_DRAIN) @(posedge clk);
  endtask

  task automatic check_all_wb();
    for (int o = 0; o < OUT_SLOTS; o++)
      check_wb(outs[o].slot, outs[o].next, 1'b1, ins[0], 1'b0, failed_sa.exists(outs[o].sa));
    for (int i = 0; i < IN_SLOTS; i++) check_wb(ins[i].slot, '0, 1'b0, ins[i], 1'b1);
  endtask

  task automatic progress(input string phase);
    int issued = 0;
    int waits = 0;
    foreach (outs[o]) begin
      issued += outs[o].issued;
      waits += outs[o].waits;
    end
    $display(
        "%0d: %s: %0d numbers issued, %0d lease waits, %0d overflows, %0d pre-checks (%0d replays), %0d commits (%0d replays), %0d lease writes",
        cycle, phase, issued, waits, overflows, checks_done, in_replays, commits_done, commit_dups,
        lease_writes);
  endtask

  task automatic test_replay_never_dup(input logic esn, input int checks_wanted);
    fill_all(64'd1, esn, esn ? 64'h0000_0003_0000_0100 : 64'd5000, esn, 1024);
    repeat (200) @(posedge clk);
    run_traffic(6000);
    progress("random traffic");
    check_all_wb();
    if (commits_done < 1000 || checks_done < checks_wanted) fail("too little traffic");
  endtask

  task automatic test_access_counts();
    fill_all(64'd1, 1'b1, 64'h0000_0003_0000_0100, 1'b1, 1024);
    repeat (50) @(posedge clk);
    check_counts("after fills");
    repeat (200) @(posedge clk);
    check_counts("idle");
    run_traffic(4000);
    check_counts("random traffic");
    check_all_wb();
    repeat (CHECK_DRAIN) @(posedge clk);
    check_counts("write-backs");
    if (window_expected < 2000 || seq_write_expected < 500) fail("too little traffic");
  endtask

  // The design bound: four cycles of waiting, then at most three commit writes already in flight
  localparam int PRECHECK_WAIT_BOUND = 7;

  task automatic test_precheck_wait();
    fill_all(64'd1, 1'b1, 64'h0000_0003_0000_0100, 1'b1, 1024);
    repeat (50) @(posedge clk);
    out_rate = 0;
    in_rate = 100;
    commit_rate = 100;
    run_traffic(6000);
    progress("commit flood");
    check_all_wb();
    $display("%0d pre-checks and %0d commits, longest pre-check wait %0d cycles, bound %0d",
             checks_done, commits_done, check_wait_max, PRECHECK_WAIT_BOUND);
    if (check_wait_max > PRECHECK_WAIT_BOUND) fail("a pre-check waited past the bound");
    if (check_wait_max == 0) fail("no pre-check ever waited, the flood did not load the port");
    if (commits_done < 2000 || checks_done < 500) fail("too little traffic");
  endtask

  task automatic test_esn_wrap();
    // The top sits just below the low-half wrap, so commits straddle it
    fill_all(64'd1, 1'b1, 64'h0000_0004_ffff_ffe0, 1'b1, 64);
    repeat (200) @(posedge clk);
    run_traffic(3000);
    progress("across the wrap");
    check_all_wb();
    for (int i = 0; i < IN_SLOTS; i++) begin
      if (ins[i].top[63:32] != 32'h5)
        fail($sformatf("slot %0d top %0h did not cross the wrap", ins[i].slot, ins[i].top));
    end
    // Then just above it, where the window reaches back before the wrap
    fill_all(64'd1, 1'b1, 64'h0000_0005_0000_0010, 1'b1, 64);
    repeat (200) @(posedge clk);
    run_traffic(3000);
    progress("window straddling the wrap");
    check_all_wb();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Directed inbound stream on slot 0: pre-check at dispatch, lanes of random latency, commit in
  // order. A lane fails the ICV when the inferred number differs from the one the peer sealed.

  typedef struct {
    seq_t   sent;
    seq_t   used;
    logic   replay;
    longint due;
  } lane_job_t;

  seq_t stream_sent[$];
  lane_job_t lane_jobs[$];
  seq_t stream_committing[$];
  seq_t stream_delivered[$];
  int stream_replays = 0;
  int stream_icv = 0;
  int stream_finished = 0;

  always @(posedge clk) begin
    if (rst_n && directed) begin
      if (disp.resp_valid) begin
        automatic lane_job_t job;
        job.sent = stream_sent.pop_front();
        job.used = disp.resp_check_seq;
        job.replay = disp.resp_replay;
        job.due = cycle + longint'($urandom_range(30, 4));
        if (lane_jobs.size() != 0 && lane_jobs[$].due > job.due) job.due = lane_jobs[$].due;
        lane_jobs.push_back(job);
      end
      if (com.resp_valid) begin
        automatic seq_t committed = stream_committing.pop_front();
        if (com.resp_replay) stream_replays++;
        else stream_delivered.push_back(committed);
        stream_finished++;
      end
    end
  end

  // Build the stream of the top-level wrap test: climb to 2^32 - 1 with two holes, cross the
  // wrap, fill the holes, repeat numbers, then go behind the window and past the next wrap
  function automatic void wrap_stream(input int window, input logic repeat_first_above,
                                      output seq_t packets[$], output bit holds[$]);
    seq_t wrap = 64'h1_0000_0000;
    packets.delete();
    holds.delete();
    packets.push_back(wrap - 4096);
    holds.push_back(1'b0);
    for (seq_t n = wrap - 16; n < wrap; n++) begin
      if (n != wrap - 11 && n != wrap - 6) begin
        packets.push_back(n);
        holds.push_back(n == wrap - 16);
      end
    end
    for (seq_t n = wrap; n < wrap + 4; n++) begin
      // Optionally send 2^32 + 1 where 2^32 was due, as the peer would after a slip
      packets.push_back(repeat_first_above && n == wrap ? wrap + 1 : n);
      holds.push_back(1'b0);
    end
    packets.push_back(wrap - 11);
    packets.push_back(wrap - 6);
    packets.push_back(packets[packets.size()-3]);
    packets.push_back(wrap - 8);
    packets.push_back(wrap + 1);
    repeat (5) holds.push_back(1'b0);
    packets.push_back(wrap - seq_t'(window) - 40);
    holds.push_back(1'b1);
    packets.push_back(2 * wrap + 5);
    holds.push_back(1'b0);
    for (seq_t n = wrap + 4; n < wrap + 8; n++) begin
      packets.push_back(n);
      holds.push_back(1'b0);
    end
  endfunction

  // Take the stream one packet at a time against the window of every earlier packet
  function automatic void stream_model(input seq_t packets[$], input int window, output int replays,
                                       output int icv, output seq_t delivered[$]);
    in_slot_t state;
    state.esn = 1'b1;
    state.window = window;
    state.top = '0;
    replays = 0;
    icv = 0;
    delivered.delete();
    foreach (packets[n]) begin
      bit   negative;
      seq_t s;
      s = infer(state, packets[n][31:0], negative);
      if (negative || replay_of(state, s)) begin
        replays++;
      end else if (s != packets[n]) begin
        icv++;
      end else begin
        accept_into(state, s);
        delivered.push_back(s);
      end
    end
  endfunction

  task automatic dispatch_stream(input seq_t packets[$], input bit holds[$]);
    foreach (packets[n]) begin
      // Wait for every earlier packet to finish before a held one
      if (holds[n]) begin
        while (stream_finished != n) @(negedge clk);
      end
      @(negedge clk);
      disp.req_valid = 1'b1;
      disp.req_dir = DIR_IN;
      disp.req_slot = ins[0].slot;
      disp.req_esn = 1'b1;
      disp.req_window = WINDOW_SIZE_W'(ins[0].window);
      disp.req_seq_low = packets[n][31:0];
      out_pick = -1;
      stream_sent.push_back(packets[n]);
      do @(posedge clk); while (!disp.req_ready);
      repeat ($urandom_range(2)) @(posedge clk);
    end
  endtask

  task automatic commit_stream(input int count);
    int taken = 0;
    while (taken < count) begin
      @(negedge clk);
      if (lane_jobs.size() != 0 && lane_jobs[0].due <= cycle) begin
        automatic lane_job_t job = lane_jobs.pop_front();
        taken++;
        if (job.replay) begin
          stream_replays++;
          stream_finished++;
        end else if (job.used != job.sent) begin
          stream_icv++;
          stream_finished++;
        end else begin
          com.req_valid = 1'b1;
          com.req_slot = ins[0].slot;
          com.req_seq = job.used;
          com.req_window = WINDOW_SIZE_W'(ins[0].window);
          com.req_update = 1'b1;
          commit_req = '{0, job.used, 1'b1, 1'b0};
          stream_committing.push_back(job.used);
          do @(posedge clk); while (!com.req_ready);
        end
      end
    end
  endtask

  task automatic run_wrap_stream(input int window, input logic repeat_first_above);
    seq_t packets[$];
    bit holds[$];
    int replays_expected;
    int icv_expected;
    seq_t delivered_expected[$];
    string label;
    label = $sformatf("window %0d%s", window, repeat_first_above ? ", 2^32 + 1 sent twice" : "");

    // Start from SA_ADD: top 0 and an empty bitmap
    reset_engine();
    fill_all(64'd1, 1'b1, 64'd0, 1'b1, window);
    repeat (50) @(posedge clk);
    wrap_stream(window, repeat_first_above, packets, holds);
    stream_model(packets, window, replays_expected, icv_expected, delivered_expected);
    stream_replays = 0;
    stream_icv = 0;
    stream_finished = 0;
    stream_delivered.delete();

    // Send the stream and wait for the last commit answer
    directed = 1'b1;
    fork
      dispatch_stream(packets, holds);
      commit_stream(packets.size());
    join
    while (stream_finished != packets.size()) @(posedge clk);
    repeat (CHECK_DRAIN) @(posedge clk);
    directed = 1'b0;

    $display(
        "%0d: %s: %0d packets, %0d delivered (model %0d), %0d replays (model %0d), %0d ICV (model %0d)",
        cycle, label, packets.size(), stream_delivered.size(), delivered_expected.size(),
        stream_replays, replays_expected, stream_icv, icv_expected);
    if (stream_replays != replays_expected) fail($sformatf("%s: replay count differs", label));
    if (stream_icv != icv_expected) fail($sformatf("%s: ICV count differs", label));
    if (stream_delivered != delivered_expected)
      fail($sformatf("%s: delivered numbers differ from the model", label));
    if (ins[0].top != 64'h1_0000_0007)
      fail($sformatf("%s: model top %0h, not 2^32 + 7", label, ins[0].top));
    check_all_wb();
  endtask

  task automatic test_esn_wrap_sequence();
    run_wrap_stream(64, 1'b0);
    run_wrap_stream(1024, 1'b0);
    run_wrap_stream(64, 1'b1);
    run_wrap_stream(1024, 1'b1);
  endtask

  task automatic test_overflow();
    fill_all(64'h0000_0000_ffff_ffe0, 1'b0, 64'd100, 1'b0, 64);
    repeat (200) @(posedge clk);
    in_rate = 0;
    commit_rate = 0;
    run_traffic(2000);
    progress("non-ESN overflow");
    foreach (outs[o]) begin
      if (outs[o].next != 64'h1_0000_0000)
        fail($sformatf("slot %0d ended at %0h", outs[o].slot, outs[o].next));
    end
    if (overflows == 0) fail("no overflow seen");
    check_all_wb();
    // ESN goes on past 2^32 and stops at 2^64
    overflows = 0;
    fill_all(64'hffff_ffff_ffff_ffe8, 1'b1, 64'd100, 1'b1, 64);
    repeat (200) @(posedge clk);
    run_traffic(2000);
    progress("ESN overflow");
    if (overflows == 0) fail("no ESN overflow seen");
    foreach (outs[o])
      if (outs[o].next != 0) fail($sformatf("slot %0d ended at %0h", outs[o].slot, outs[o].next));
  endtask

  task automatic test_lease();
    int issued;
    // No number before the lease response
    hold_responses = 1;
    in_rate = 0;
    commit_rate = 0;
    fill_all(64'd77, 1'b0, 64'd100, 1'b0, 64);
    run_traffic(500);
    progress("lease responses held");
    foreach (outs[o]) if (outs[o].issued != 0) fail("number issued before the lease response");
    // A reset before the response leaves nothing issued, and the refill leases again
    reset_engine();
    hold_responses = 0;
    lease_writes   = 0;
    fill_all(64'd77, 1'b0, 64'd100, 1'b0, 64);
    run_traffic(2000);
    progress("after reset");
    if (lease_writes < OUT_SLOTS) fail("refill wrote no lease");
    foreach (outs[o])
      if (outs[o].issued == 0) fail($sformatf("slot %0d issued nothing", outs[o].slot));
    // Short leases renew at half and slow memory makes dispatch wait
    lease_length = 32'd16;
    mem_latency_max = 200;
    fill_all(64'd1000, 1'b0, 64'd100, 1'b0, 64);
    run_traffic(6000);
    progress("short leases");
    issued = 0;
    foreach (outs[o]) issued += outs[o].issued;
    if (lease_writes < issued / 16) fail("leases were not renewed");
    check_all_wb();
    // Fast memory and a long lease never make dispatch wait after the first lease
    lease_length = 32'd64;
    mem_latency_max = 4;
    fill_all(64'd5000, 1'b0, 64'd100, 1'b0, 64);
    repeat (100) @(posedge clk);
    foreach (outs[o]) outs[o].waits = 0;
    run_traffic(4000);
    progress("renewal ahead of use");
    foreach (outs[o])
      if (outs[o].waits != 0) fail($sformatf("slot %0d waited with numbers left", outs[o].slot));
  endtask

  // Lease events toward dispatch
  int lease_fills_seen = 0;
  int lease_dones_seen = 0;
  always @(posedge clk) begin
    if (rst_n && disp.lease_fill_valid) lease_fills_seen++;
    if (rst_n && disp.lease_done_valid) lease_dones_seen++;
  end

  // Two lease writes of one slot open at once, as a fill of a record not yet added and the
  // SA_ADD after it leave them: no number and no answer to dispatch until the second is answered
  task automatic test_lease_two_fills();
    hold_responses = 1;
    in_rate = 0;
    commit_rate = 0;
    lease_writes = 0;
    fill_all(64'd500, 1'b0, 64'd100, 1'b0, 64);
    fill_all(64'd1, 1'b0, 64'd100, 1'b0, 64);
    while (lease_writes < 2 * OUT_SLOTS) @(negedge clk);
    lease_dones_seen = 0;
    hold_responses   = 0;
    while (lease_open.size() > OUT_SLOTS) @(negedge clk);
    hold_responses = 1;
    run_traffic(500);
    progress("first leases answered");
    foreach (outs[o]) begin
      if (outs[o].issued != 0) begin
        fail($sformatf(
             "slot %0d issued %0d numbers with its second lease open", outs[o].slot, outs[o].issued
             ));
      end
    end
    if (lease_dones_seen != 0) fail("a slot with a lease write open was reported answered");
    hold_responses = 0;
    run_traffic(2000);
    progress("second leases answered");
    foreach (outs[o])
      if (outs[o].issued == 0) fail($sformatf("slot %0d issued nothing", outs[o].slot));
    if (lease_fills_seen != 2 * OUT_SLOTS || lease_dones_seen != OUT_SLOTS || lease_writes != 2 * OUT_SLOTS)
      fail($sformatf(
           "%0d lease writes, %0d fill leases and %0d answers reported to dispatch",
           lease_writes,
           lease_fills_seen,
           lease_dones_seen
           ));
  endtask

  // A thrasher fills outbound slots back to back, so with lease writes answered after 2,000
  // cycles its fill leases hold every place open to fills at every read of outs[0]. The renewal
  // must still be written before any fill taken after it became due, and at once, because a
  // place is kept for it.
  logic thrash = 1'b0;

  task automatic thrash_fills();
    replay_window_t empty;
    empty = '0;
    for (int k = 0; thrash; k++) begin
      fill_slot(slot_t'(600 + k % 400), 1000 + k, DIR_OUT, 64'd1, empty);
    end
  endtask

  task automatic test_lease_renewal_first();
    int issued_before;
    in_rate = 0;
    commit_rate = 0;
    out_rate = 4;
    same_slot = 1'b1;
    lease_length = 32'd64;
    mem_latency_min = 2000;
    mem_latency_max = 2000;
    watchdog = 60000;
    fill_all(64'd1, 1'b0, 64'd100, 1'b0, 64);
    while (!lease_confirmed.exists(outs[0].sa)) @(negedge clk);
    renewal_check = 1'b1;
    thrash = 1'b1;
    fork
      thrash_fills();
    join_none
    issued_before = outs[0].issued;
    run_traffic(24000);
    thrash = 1'b0;
    progress("renewals beside a full lease write queue");
    $display(
        "%0d renewals due (%0d with the fill places taken), %0d written, at most %0d cycles after they were due, %0d numbers issued",
        renewals_due, renewals_due_full, renewals_written, renewal_wait_max,
        outs[0].issued - issued_before);
    if (renewals_due_full < 4) fail("the fills seldom held their places when a renewal was due");
    if (renewal_wait_max > 64) fail("a renewal waited for a place in the lease write queue");
    if (renewals_written < renewals_due - 1) fail("renewals were not written");
    if (outs[0].issued - issued_before < 5 * 64) fail("too few numbers issued on the renewed SA");
  endtask

  // Every error leaves exactly one expiry and one event, and the slot answers a write-back
  task automatic check_errors(input string phase, input int errors_wanted);
    event_ready_pct = 100;
    repeat (64) @(posedge clk);
    $display("%0d: %s: %0d lease errors, %0d expiries, %0d events", cycle, phase, lease_errors,
             expires_seen, events_seen);
    if (lease_errors < errors_wanted)
      fail($sformatf("%s: %0d lease errors, at least %0d wanted", phase, lease_errors, errors_wanted
           ));
    if (expires_seen != lease_errors + restores || events_seen != lease_errors)
      fail($sformatf(
           "%s: %0d expiries and %0d events for %0d errors",
           phase,
           expires_seen,
           events_seen,
           lease_errors
           ));
    check_all_wb();
  endtask

  // Refill every slot and run outbound traffic
  task automatic error_round(input seq_t start, input int cycles, input int round);
    fill_all(start, 1'b0, 64'd100, 1'b0, 64);
    run_traffic(cycles);
    progress($sformatf("round %0d", round));
  endtask

  // The lease written at fill has an error response
  task automatic test_lease_error_fill();
    in_rate = 0;
    commit_rate = 0;
    error_first_pct = 50;
    event_ready_pct = 30;
    for (int round = 0; round < 6; round++) begin
      error_round(64'd1 + seq_t'(round * 1000), 1500, round);
      foreach (outs[o])
      if (failed_sa.exists(outs[o].sa) && outs[o].issued != 0)
        fail($sformatf("slot %0d issued %0d numbers without a lease", outs[o].slot, outs[o].issued
             ));
    end
    check_errors("fill errors", 4);

    // A refill without errors leases and issues again
    error_first_pct = 0;
    lease_writes = 0;
    fill_all(64'd9000, 1'b0, 64'd100, 1'b0, 64);
    run_traffic(1500);
    progress("refill");
    foreach (outs[o])
      if (outs[o].issued == 0)
        fail($sformatf("slot %0d issued nothing after a refill", outs[o].slot));
    check_errors("refill", 4);
  endtask

  // A renewal write has an error response while numbers of the older lease are issued
  task automatic test_lease_error_renew();
    in_rate = 0;
    commit_rate = 0;
    out_rate = 80;
    lease_length = 32'd32;
    mem_latency_max = 60;
    error_renew_pct = 25;
    event_ready_pct = 20;
    for (int round = 0; round < 4; round++) begin
      error_round(64'd5 + seq_t'(round * 100000), 4000, round);
      foreach (outs[o])
      if (failed_sa.exists(outs[o].sa) && outs[o].issued < int'(lease_length))
        fail($sformatf("slot %0d failed before its first renewal", outs[o].slot));
    end
    check_errors("renewal errors", 4);

    // A reset with errors owed loses nothing that a refill needs
    error_renew_pct = 0;
    reset_engine();
    fill_all(64'd700000, 1'b0, 64'd100, 1'b0, 64);
    run_traffic(3000);
    progress("after reset");
    foreach (outs[o])
      if (outs[o].issued == 0) fail($sformatf("slot %0d issued nothing after reset", outs[o].slot));
  endtask

  // A fill of a record expired on a lease error leases nothing, issues nothing and answers the
  // expiry at write-back until a fill of a record without it
  task automatic test_lease_expired_fill();
    in_rate = 0;
    commit_rate = 0;
    lease_writes = 0;
    for (int o = 0; o < OUT_SLOTS; o += 2) fill_expired[o] = 1;
    fill_all(64'd40, 1'b0, 64'd100, 1'b0, 64);
    run_traffic(2000);
    progress("expired records filled");
    foreach (outs[o]) begin
      if (fill_expired.exists(o) && outs[o].issued != 0)
        fail($sformatf(
             "slot %0d of an expired record issued %0d numbers", outs[o].slot, outs[o].issued));
      if (!fill_expired.exists(o) && outs[o].issued == 0)
        fail($sformatf("slot %0d issued nothing", outs[o].slot));
    end
    if (lease_writes != OUT_SLOTS - fill_expired.num())
      fail($sformatf(
           "%0d lease writes for %0d live records", lease_writes, OUT_SLOTS - fill_expired.num()));
    check_errors("expired fills", 0);

    $display("refill from records without the expiry");
    fill_expired.delete();
    fill_all(64'd5000, 1'b0, 64'd100, 1'b0, 64);
    run_traffic(2000);
    progress("refill");
    foreach (outs[o])
      if (outs[o].issued == 0)
        fail($sformatf("slot %0d issued nothing after a refill", outs[o].slot));
    check_errors("refill", 0);
  endtask

  task automatic test_reset_mid_traffic();
    fill_all(64'd1, 1'b1, 64'h0000_0001_0000_0000, 1'b1, 256);
    repeat (200) @(posedge clk);
    traffic = 1'b1;
    repeat (1500) @(posedge clk);
    progress("before reset");
    reset_engine();
    // The first cycle after reset: a fill and requests find the unit ready
    fill_all(64'd9, 1'b0, 64'd300, 1'b0, 128);
    repeat (200) @(posedge clk);
    run_traffic(3000);
    progress("after reset");
    check_all_wb();
  endtask

  initial begin
    disp.req_valid = 1'b0;
    disp.take_valid = 1'b0;
    com.req_valid = 1'b0;
    fil.seq_valid = 1'b0;
    fil.stats_valid = 1'b0;
    fil.lease_expired = 1'b0;
    wbi.seq_req_valid = 1'b0;
    wbi.stats_req_valid = 1'b0;
    take_now = '{1'b0, '0, '0};
    if (!$value$plusargs("test=%s", test_name)) test_name = "seq_replay_never_dup";
    void'($value$plusargs("watchdog=%d", watchdog));
    if ($test$plusargs("same_slot")) same_slot = 1'b1;
    if ($test$plusargs("trace")) trace = 1'b1;
    $display("test %s", test_name);
    reset_engine();
    case (test_name)
      "seq_replay_never_dup": test_replay_never_dup(1'b1, 500);
      "seq_replay_non_esn": test_replay_never_dup(1'b0, 500);
      "seq_back_to_back": begin
        out_rate = 70;
        commit_rate = 90;
        // Commits take the window port first, so pre-checks get fewer turns
        test_replay_never_dup(1'b1, 100);
      end
      "seq_esn_wrap_window_straddle": test_esn_wrap();
      "seq_esn_wrap_sequence": test_esn_wrap_sequence();
      "seq_overflow_non_esn": test_overflow();
      "seq_lease_before_issue": test_lease();
      "seq_lease_two_fills": test_lease_two_fills();
      "seq_reset_mid_traffic": test_reset_mid_traffic();
      "seq_access_counts": test_access_counts();
      "seq_precheck_wait": test_precheck_wait();
      "seq_lease_error_fill": test_lease_error_fill();
      "seq_lease_error_renew": test_lease_error_renew();
      "seq_lease_expired_fill": test_lease_expired_fill();
      "seq_lease_renewal_first": test_lease_renewal_first();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

endmodule
