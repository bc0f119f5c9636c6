// SPI lookup unit testbench
module tb_spi_lookup;

  import mcx_pkg::*;

  typedef logic [TENANT_W+$bits(spi_t)-1:0] key_t;

  localparam int unsigned Capacity = 2 * SPI_BUCKETS * SPI_WAYS;
  localparam int unsigned FullFloorPercent = 90;
  localparam int unsigned ClearCycles = SPI_BUCKETS;
  localparam int unsigned EntryWidth = 1 + $bits(key_t) + SA_W;
  localparam longint unsigned Open = 64'hffff_ffff_ffff_ffff;

  typedef struct {
    key_t            key;
    longint unsigned start;
    longint unsigned finish;
    bit              changes;
    bit              new_present;
    sa_t             new_sa;
    int              observed_new;
  } cmd_record_t;

  typedef struct {
    bit   delete_key;
    key_t key;
    sa_t  sa;
  } cmd_t;

  typedef struct {
    pkt_desc_t       desc;
    bit              lookup;
    bit              directed;
    key_t            key;
    longint unsigned accepted;
    bit              old_present;
    sa_t             old_sa;
  } sent_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  mcx_desc_if in_if ();
  mcx_desc_if out_if ();
  mcx_spi_cmd_if cmd_if ();

  mcx_spi_lookup dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_desc(in_if.sink),
      .out_desc(out_if.source),
      .cmd(cmd_if.server)
  );

  always #5 clk = ~clk;

  // Test state
  string test_name;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = 4_000_000;
  longint unsigned release_edges = 0;
  int errors = 0;

  // Reference model
  sa_t model_sa[key_t];
  int resident_index[key_t];
  key_t resident_keys[$];

  // Command driver state
  cmd_t cmd_queue[$];
  cmd_t cmd_cur;
  bit cmd_open = 1'b0;
  bit cmd_presented = 1'b0;
  int active_record = -1;
  cmd_record_t records[$];
  int key_records[key_t][$];
  int cmds_completed = 0;
  cmd_status_e last_status;
  int table_full_count = 0;
  int table_full_low = 0;
  int engine_writes = 0;
  int inserts_with_moves = 0;
  int max_moves = 0;
  longint unsigned max_cmd_cycles = 0;

  // Descriptor driver state
  sent_t sent[$];
  pkt_desc_t directed[$];
  bit stream_on = 1'b0;
  bit in_directed = 1'b0;
  bit chase_moves = 1'b0;
  int chased_lookups = 0;
  bit hold_through_reset = 1'b0;
  int in_rate = 100;
  int out_ready_rate = 100;
  int resident_percent = 60;
  int cmd_key_percent = 5;
  int pass_percent = 15;
  int unsigned desc_id = 0;

  // Scoreboard counters
  int lookups_checked = 0;
  int passes_checked = 0;
  int hits = 0;
  int misses = 0;
  int hits_during_insert = 0;
  int directed_hits = 0;
  int directed_passes = 0;
  int early_transfers = 0;
  int key_hits[key_t];
  int key_misses[key_t];

  function automatic void fail(input string message);
    errors++;
    $display("ERROR @%0d: %s", cycle, message);
    if (errors >= 20) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic key_t make_key(input tenant_t tenant, input spi_t spi);
    return {tenant, spi};
  endfunction

  function automatic key_t random_key();
    return {TENANT_W'($urandom_range(TENANTS - 1)), spi_t'($urandom())};
  endfunction

  // Model updates
  function automatic void model_add(input key_t key, input sa_t sa);
    model_sa[key] = sa;
    resident_index[key] = resident_keys.size();
    resident_keys.push_back(key);
  endfunction

  function automatic void model_remove(input key_t key);
    int   index;
    key_t last;
    index = resident_index[key];
    last = resident_keys[resident_keys.size()-1];
    resident_keys[index] = last;
    resident_index[last] = index;
    void'(resident_keys.pop_back());
    resident_index.delete(key);
    model_sa.delete(key);
  endfunction

  function automatic void model_clear();
    model_sa.delete();
    resident_index.delete();
    resident_keys.delete();
  endfunction

  function automatic int load_percent();
    return int'((longint'(resident_keys.size()) * 100) / Capacity);
  endfunction

  // Descriptor generation
  function automatic pkt_desc_t random_desc();
    logic [511:0] bits;
    pkt_desc_t desc;
    for (int word = 0; word < 16; word++) begin
      bits[word*32+:32] = $urandom();
    end
    desc = pkt_desc_t'(bits[$bits(pkt_desc_t)-1:0]);
    desc.seq_low = desc_id;
    desc_id++;
    return desc;
  endfunction

  function automatic pkt_desc_t lookup_desc(input key_t key);
    pkt_desc_t desc;
    desc = random_desc();
    desc.pkt.dir = DIR_IN;
    desc.action = ACTION_APPLY;
    desc.drop_reason = DROP_NONE;
    desc.pkt.tenant = key[$bits(spi_t)+:TENANT_W];
    desc.spi = key[$bits(spi_t)-1:0];
    return desc;
  endfunction

  // Pass-through kinds carry a resident key, so a wrong lookup would change them
  function automatic pkt_desc_t pass_desc(input int kind);
    pkt_desc_t desc;
    desc = lookup_desc(
        resident_keys.size() > 0 ? resident_keys[$urandom_range(
            resident_keys.size()-1)] : random_key()
    );
    case (kind % 5)
      0: desc.pkt.dir = DIR_OUT;
      1: desc.action = ACTION_BYPASS;
      2: desc.action = ACTION_EXCEPTION;
      3: begin
        desc.action = ACTION_DROP;
        desc.drop_reason = DROP_POLICY;
      end
      default: begin
        desc.pkt.dir = DIR_OUT;
        desc.action  = ACTION_BYPASS;
      end
    endcase
    return desc;
  endfunction

  function automatic pkt_desc_t stream_desc();
    int   choice;
    key_t key;
    choice = $urandom_range(99);
    if (choice < pass_percent) begin
      return pass_desc($urandom_range(4));
    end
    choice = $urandom_range(99);
    if (choice < resident_percent && resident_keys.size() > 0) begin
      key = resident_keys[$urandom_range(resident_keys.size()-1)];
    end else if (choice < resident_percent + cmd_key_percent && cmd_open) begin
      key = cmd_cur.key;
    end else if (choice < resident_percent + cmd_key_percent + 10 && resident_keys.size() > 0) begin
      // Same SPI under a neighbouring tenant, or a neighbouring SPI
      key = resident_keys[$urandom_range(resident_keys.size()-1)];
      key = $urandom_range(1) ? (key ^ {TENANT_W'(1), spi_t'(0)}) : (key ^ key_t'(1));
    end else begin
      key = random_key();
    end
    return lookup_desc(key);
  endfunction

  // Bucket of a key in table 0, used only to pick colliding stimulus
  function automatic logic [SPI_BUCKET_W-1:0] table0_bucket(input key_t key);
    logic [31:0] crc;
    logic [39:0] data;
    data = 40'(key);
    crc  = '1;
    for (int bit_index = 0; bit_index < 40; bit_index++) begin
      crc = (crc >> 1) ^ ((crc[0] ^ data[bit_index]) ? 32'hEDB8_8320 : 32'd0);
    end
    return ~crc[SPI_BUCKET_W-1:0];
  endfunction

  // Two keys of one tenant in one table-0 bucket. Keys that differ only in the tenant never
  // share a bucket, because both CRCs map every nonzero tenant difference to a nonzero offset.
  function automatic void colliding_pair(output key_t first, output key_t second);
    first = random_key();
    forever begin
      second = {first[$bits(spi_t)+:TENANT_W], spi_t'($urandom())};
      if (second != first && table0_bucket(second) == table0_bucket(first)) begin
        return;
      end
    end
  endfunction

  function automatic bit is_lookup(input pkt_desc_t desc);
    return desc.pkt.dir == DIR_IN && desc.action == ACTION_APPLY;
  endfunction

  // Clock, watchdog and reset bookkeeping
  always @(posedge clk) begin
    cycle <= cycle + 1;
    release_edges <= rst_n ? release_edges + 1 : 0;
    if (cycle > max_cycles) begin
      $display("ERROR: watchdog after %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  function automatic bit transfer_forbidden();
    return !rst_n || release_edges + 1 <= ClearCycles;
  endfunction

  // Descriptor source
  always @(posedge clk) begin
    if (in_if.valid && in_if.ready) begin
      sent_t entry;
      if (transfer_forbidden()) begin
        early_transfers++;
        fail($sformatf("descriptor accepted %0d edges after reset", release_edges + 1));
      end
      entry.desc = in_if.desc;
      entry.lookup = is_lookup(in_if.desc);
      entry.directed = in_directed;
      entry.key = make_key(in_if.desc.pkt.tenant, in_if.desc.spi);
      entry.accepted = cycle;
      entry.old_present = model_sa.exists(entry.key);
      entry.old_sa = entry.old_present ? model_sa[entry.key] : '0;
      sent.push_back(entry);
    end
    if (!rst_n) begin
      sent.delete();
      if (!hold_through_reset) begin
        in_if.valid <= 1'b0;
      end
    end else if (!in_if.valid || in_if.ready) begin
      in_directed = 1'b0;
      if (directed.size() > 0) begin
        in_if.valid <= 1'b1;
        in_if.desc  <= directed.pop_front();
        in_directed = 1'b1;
      end else if (stream_on && $urandom_range(99) < in_rate) begin
        in_if.valid <= 1'b1;
        in_if.desc  <= stream_desc();
      end else begin
        in_if.valid <= 1'b0;
      end
    end
  end

  // Descriptor sink and scoreboard
  function automatic void check_output(input pkt_desc_t got);
    sent_t     entry;
    pkt_desc_t hit_form;
    pkt_desc_t miss_form;
    bit        got_present;
    bit        allowed;
    int        new_record;
    if (sent.size() == 0) begin
      fail("output descriptor with nothing outstanding");
      return;
    end
    entry = sent.pop_front();
    if (!entry.lookup) begin
      passes_checked++;
      directed_passes += entry.directed;
      if (got !== entry.desc) begin
        fail($sformatf("pass-through descriptor %0d changed", entry.desc.seq_low));
      end
      return;
    end

    // Classify the result as a hit or a miss
    hit_form = entry.desc;
    hit_form.pkt.sa = got.pkt.sa;
    hit_form.pkt.sa_valid = 1'b1;
    miss_form = entry.desc;
    miss_form.action = ACTION_DROP;
    miss_form.drop_reason = DROP_UNKNOWN_SPI;
    if (got === hit_form) begin
      got_present = 1'b1;
    end else if (got === miss_form) begin
      got_present = 1'b0;
    end else begin
      fail($sformatf("lookup descriptor %0d corrupted", entry.desc.seq_low));
      return;
    end
    lookups_checked++;

    // The old mapping, or the new one of a command that overlapped the lookup
    allowed = got_present == entry.old_present && (!got_present || got.pkt.sa == entry.old_sa);
    new_record = -1;
    if (!allowed && key_records.exists(entry.key)) begin
      // The earliest overlapping command explains the result, so a later one is not blamed
      for (int position = 0; position < key_records[entry.key].size() && !allowed; position++) begin
        cmd_record_t record;
        record = records[key_records[entry.key][position]];
        if (record.changes && record.start <= cycle && record.finish >= entry.accepted &&
            got_present == record.new_present &&
            (!got_present || got.pkt.sa == record.new_sa)) begin
          allowed = 1'b1;
          new_record = key_records[entry.key][position];
        end
      end
    end
    if (!allowed) begin
      fail($sformatf(
           "key %h: lookup %0d gave %s sa %h, model has %s sa %h",
           entry.key,
           entry.desc.seq_low,
           got_present ? "hit" : "miss",
           got.pkt.sa,
           entry.old_present ? "present" : "absent",
           entry.old_sa
           ));
      return;
    end
    if (new_record >= 0 && records[new_record].finish == Open) begin
      records[new_record].observed_new++;
    end
    if (got_present) begin
      hits++;
      if (entry.directed) begin
        key_hits[entry.key] = key_hits.exists(entry.key) ? key_hits[entry.key] + 1 : 1;
        directed_hits++;
      end
      if (cmd_open && !cmd_cur.delete_key && cmd_cur.key != entry.key) begin
        hits_during_insert++;
      end
    end else begin
      misses++;
      if (entry.directed) begin
        key_misses[entry.key] = key_misses.exists(entry.key) ? key_misses[entry.key] + 1 : 1;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (out_if.valid && out_if.ready) begin
      if (transfer_forbidden()) begin
        fail("descriptor output during reset or clearing");
      end else begin
        check_output(out_if.desc);
      end
    end
    out_if.ready <= $urandom_range(99) < out_ready_rate;
  end

  // Command driver
  function automatic void complete_command(input cmd_status_e status);
    bit present;
    cmd_status_e expected;
    present = model_sa.exists(cmd_cur.key);
    last_status = status;
    cmds_completed++;
    if (cycle - records[active_record].start > max_cmd_cycles) begin
      max_cmd_cycles = cycle - records[active_record].start;
    end
    if (cmd_cur.delete_key) begin
      expected = present ? STATUS_OK : STATUS_NO_SA;
      if (status != expected) begin
        fail($sformatf(
             "delete %h: status %s, expected %s", cmd_cur.key, status.name(), expected.name()));
      end
      if (status == STATUS_OK && present) begin
        model_remove(cmd_cur.key);
      end
    end else if (present) begin
      if (status != STATUS_DUP_SPI) begin
        fail($sformatf("insert of resident %h: status %s", cmd_cur.key, status.name()));
      end
    end else if (status == STATUS_OK) begin
      model_add(cmd_cur.key, cmd_cur.sa);
      if (engine_writes > 1) begin
        inserts_with_moves++;
      end
      if (engine_writes - 1 > max_moves) begin
        max_moves = engine_writes - 1;
      end
    end else if (status == STATUS_TABLE_FULL) begin
      table_full_count++;
      if (load_percent() < FullFloorPercent) begin
        table_full_low++;
        fail($sformatf("table full at %0d entries (%0d%%)", resident_keys.size(), load_percent()));
      end
    end else begin
      fail($sformatf("insert %h: status %s", cmd_cur.key, status.name()));
    end

    // A failed command must not have been seen to change the table
    records[active_record].finish = cycle;
    if (status != STATUS_OK) begin
      records[active_record].changes = 1'b0;
      if (records[active_record].observed_new > 0) begin
        fail($sformatf(
             "key %h: lookups saw a change that the %s command did not make",
             cmd_cur.key,
             status.name()
             ));
      end
    end
  endfunction

  // Chase moves: every key in a bucket the engine has just written is looked up next, while its
  // old copy may still be in place
  always @(posedge clk) begin
    if (dut.table_port.req_grant && dut.table_port.req_write) begin
      engine_writes++;
      if (chase_moves) begin
        for (int way = 0; way < SPI_WAYS; way++) begin
          logic [EntryWidth-1:0] entry;
          entry = dut.table_port.req_data[way*EntryWidth+:EntryWidth];
          if (entry[EntryWidth-1]) begin
            directed.push_front(lookup_desc(entry[SA_W+:$bits(key_t)]));
            chased_lookups++;
          end
        end
      end
    end
    if (!rst_n) begin
      if (active_record >= 0) begin
        records[active_record].finish = cycle;
      end
      active_record = -1;
      cmd_open = 1'b0;
      cmd_queue.delete();
      if (!hold_through_reset) begin
        cmd_if.req_valid <= 1'b0;
        cmd_presented = 1'b0;
      end
    end else begin
      if (cmd_if.req_valid && cmd_if.req_ready) begin
        cmd_record_t record;
        if (transfer_forbidden()) begin
          early_transfers++;
          fail($sformatf("command accepted %0d edges after reset", release_edges + 1));
        end
        cmd_if.req_valid <= 1'b0;
        cmd_presented = 1'b0;
        cmd_open = 1'b1;
        engine_writes = 0;
        record.key = cmd_cur.key;
        record.start = cycle;
        record.finish = Open;
        record.changes = 1'b1;
        record.new_present = !cmd_cur.delete_key;
        record.new_sa = cmd_cur.sa;
        record.observed_new = 0;
        active_record = records.size();
        records.push_back(record);
        key_records[cmd_cur.key].push_back(active_record);
      end
      if (cmd_if.resp_valid) begin
        if (!cmd_open) begin
          fail("command response with no command open");
        end else begin
          complete_command(cmd_if.resp_status);
        end
        cmd_open = 1'b0;
        active_record = -1;
      end
      if (!cmd_open && !cmd_presented && cmd_queue.size() > 0) begin
        cmd_cur = cmd_queue.pop_front();
        cmd_presented = 1'b1;
        cmd_if.req_valid <= 1'b1;
        cmd_if.req_delete <= cmd_cur.delete_key;
        cmd_if.req_tenant <= cmd_cur.key[$bits(spi_t)+:TENANT_W];
        cmd_if.req_spi <= cmd_cur.key[$bits(spi_t)-1:0];
        cmd_if.req_sa <= cmd_cur.sa;
      end
    end
  end

  // Test helpers
  task automatic apply_reset(input int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    model_clear();
    directed.delete();
    rst_n <= 1'b1;
  endtask

  task automatic wait_ready();
    while (!in_if.ready || !cmd_if.req_ready) @(posedge clk);
  endtask

  task automatic wait_commands();
    while (cmd_queue.size() > 0 || cmd_open || cmd_presented) @(posedge clk);
  endtask

  // Pause the random stream until every queued descriptor has come out
  task automatic wait_drained();
    bit stream_was_on;
    stream_was_on = stream_on;
    wait_commands();
    while (directed.size() > 0) @(posedge clk);
    stream_on = 1'b0;
    while (sent.size() > 0 || in_if.valid) @(posedge clk);
    stream_on = stream_was_on;
  endtask

  task automatic run_command(input bit delete_key, input key_t key, input sa_t sa,
                             input cmd_status_e expected);
    cmd_queue.push_back('{delete_key: delete_key, key: key, sa: sa});
    wait_commands();
    if (last_status != expected) begin
      fail($sformatf("key %h: status %s, expected %s", key, last_status.name(), expected.name()));
    end
  endtask

  // Look a key up several times and check the count of hits or misses
  task automatic expect_lookups(input key_t key, input bit present, input int count);
    int count_before;
    count_before = present ?
        (key_hits.exists(key) ? key_hits[key] : 0) : (key_misses.exists(key) ? key_misses[key] : 0);
    repeat (count) directed.push_back(lookup_desc(key));
    wait_drained();
    if ((present ? key_hits[key] : key_misses[key]) != count_before + count) begin
      fail($sformatf("key %h: expected %0d %s", key, count, present ? "hits" : "misses"));
    end
  endtask

  // Two keys that must never answer for each other
  task automatic key_pair(input key_t first, input key_t second);
    run_command(1'b0, first, 14'd10, STATUS_OK);
    expect_lookups(second, 1'b0, 4);
    run_command(1'b0, second, 14'd20, STATUS_OK);
    expect_lookups(first, 1'b1, 4);
    expect_lookups(second, 1'b1, 4);
    run_command(1'b1, first, '0, STATUS_OK);
    expect_lookups(first, 1'b0, 4);
    expect_lookups(second, 1'b1, 4);
    run_command(1'b1, second, '0, STATUS_OK);
  endtask

  task automatic random_commands(input int count, input int delete_percent, input int dup_percent,
                                 input int target_entries);
    for (int index = 0; index < count; index++) begin
      int choice;
      choice = $urandom_range(99);
      while (cmd_queue.size() > 1) @(posedge clk);
      if (choice < delete_percent && resident_keys.size() > 0) begin
        cmd_queue.push_back('{delete_key: 1'b1,
                            key: resident_keys[$urandom_range(resident_keys.size()-1)], sa: '0});
      end else if (choice < delete_percent + 3) begin
        cmd_queue.push_back('{delete_key: 1'b1, key: random_key(), sa: '0});
      end else if (choice < delete_percent + 3 + dup_percent && resident_keys.size() > 0) begin
        cmd_queue.push_back('{delete_key: 1'b0,
                            key: resident_keys[$urandom_range(resident_keys.size()-1)],
                            sa: sa_t'($urandom())});
      end else if (resident_keys.size() < target_entries) begin
        cmd_queue.push_back('{delete_key: 1'b0, key: random_key(), sa: sa_t'($urandom())});
      end
      @(posedge clk);
    end
    wait_commands();
  endtask

  task automatic fill_to(input int target_entries, input int report_every);
    int inserts;
    int next_report;
    inserts = 0;
    next_report = report_every;
    while (resident_keys.size() < target_entries) begin
      key_t key;
      while (cmd_queue.size() > 0) @(posedge clk);
      key = random_key();
      if (!model_sa.exists(key)) begin
        cmd_queue.push_back('{delete_key: 1'b0, key: key, sa: sa_t'($urandom())});
        inserts++;
      end
      if (resident_keys.size() >= next_report) begin
        $display("fill: %0d entries (%0d%%) after %0d inserts, cycle %0d, %0d lookups checked",
                 resident_keys.size(), load_percent(), inserts, cycle, lookups_checked);
        next_report += report_every;
      end
      if (inserts > 2 * target_entries) begin
        fail("fill does not progress");
        break;
      end
      @(posedge clk);
    end
    wait_commands();
  endtask

  task automatic sweep_resident();
    int expected;
    int count_before;
    wait_drained();
    expected = resident_keys.size();
    count_before = directed_hits;
    foreach (resident_keys[index]) begin
      directed.push_back(lookup_desc(resident_keys[index]));
    end
    wait_drained();
    $display("sweep: %0d resident keys looked up, %0d hits", expected,
             directed_hits - count_before);
    if (directed_hits - count_before != expected) begin
      fail($sformatf(
           "sweep gave %0d hits for %0d resident keys", directed_hits - count_before, expected));
    end
  endtask

  // Reset in mid-traffic with requests held across it
  task automatic reset_under_traffic(input int fill_entries);
    key_t old_keys[$];
    longint unsigned release_cycle;
    fill_to(fill_entries, fill_entries);
    old_keys = resident_keys;

    // Reset while a command and lookups are in flight
    cmd_queue.push_back('{delete_key: 1'b0, key: random_key(), sa: sa_t'($urandom())});
    while (!cmd_open) @(posedge clk);
    repeat ($urandom_range(3)) @(posedge clk);
    $display("reset: asserted at cycle %0d with %0d lookups in flight", cycle, sent.size());
    hold_through_reset = 1'b1;
    stream_on = 1'b0;
    apply_reset($urandom_range(1, 8));

    // Offer a descriptor and a command from the first cycle after reset
    release_cycle = cycle;
    directed.push_back(lookup_desc(old_keys[0]));
    cmd_queue.push_back('{delete_key: 1'b0, key: old_keys[0], sa: sa_t'($urandom())});
    wait_ready();
    $display("reset: ready after %0d cycles", cycle - release_cycle);
    if (cycle - release_cycle != ClearCycles + 1) begin
      fail($sformatf(
           "ready %0d cycles after reset, expected %0d", cycle - release_cycle, ClearCycles + 1));
    end
    hold_through_reset = 1'b0;
    wait_drained();

    // Every key from before the reset is gone
    for (int index = 1; index < old_keys.size() && index < 2000; index++) begin
      directed.push_back(lookup_desc(old_keys[index]));
    end
    stream_on = 1'b1;
    wait_drained();
    $display("reset: %0d old keys looked up after reset, model has %0d entries",
             old_keys.size() - 1, resident_keys.size());
  endtask

  // Tests
  task automatic test_directed();
    key_t key_a;
    int   passes_before;
    stream_on = 1'b1;
    in_rate = 40;
    out_ready_rate = 80;

    key_a = make_key(6'd5, 32'hc3c2_b98f);
    $display("directed: insert, duplicate, delete, delete missing");
    run_command(1'b0, key_a, 14'h0123, STATUS_OK);
    expect_lookups(key_a, 1'b1, 8);
    if (key_hits.exists(key_a) && model_sa[key_a] != 14'h0123) begin
      fail("model lost the inserted SA");
    end
    run_command(1'b0, key_a, 14'h0456, STATUS_DUP_SPI);
    expect_lookups(key_a, 1'b1, 8);
    run_command(1'b1, key_a, '0, STATUS_OK);
    expect_lookups(key_a, 1'b0, 8);
    run_command(1'b1, key_a, '0, STATUS_NO_SA);

    $display("directed: one SPI under two tenants");
    key_pair(make_key(6'd3, 32'h0000_1001), make_key(6'd7, 32'h0000_1001));

    // An empty table puts the first key in table 0, where the second one looks
    for (int pair = 0; pair < 2; pair++) begin
      key_t first;
      key_t second;
      colliding_pair(first, second);
      $display("directed: keys %h and %h share a bucket", first, second);
      key_pair(first, second);
    end

    $display("directed: pass-through descriptors");
    passes_before = directed_passes;
    for (int kind = 0; kind < 10; kind++) begin
      directed.push_back(pass_desc(kind));
    end
    wait_drained();
    if (directed_passes - passes_before != 10) begin
      fail("pass-through descriptors missing");
    end

    $display("directed: random inserts and deletes");
    random_commands(400, 25, 5, 300);
    sweep_resident();
  endtask

  task automatic test_move_visibility();
    int target;
    stream_on = 1'b1;
    in_rate = 100;
    out_ready_rate = 100;
    resident_percent = 70;
    cmd_key_percent = 10;
    pass_percent = 5;
    chase_moves = 1'b1;
    target = int'((longint'(Capacity) * 95 + 99) / 100);
    $display("move_visibility: filling to %0d of %0d entries at one lookup per cycle", target,
             Capacity);
    fill_to(target, 1024);
    $display("move_visibility: %0d inserts needed moves, longest path %0d moves, %0d table full",
             inserts_with_moves, max_moves, table_full_count);
    $display("move_visibility: %0d resident hits checked while an insert was open, %0d chased",
             hits_during_insert, chased_lookups);
    chase_moves = 1'b0;
    if (inserts_with_moves == 0 || hits_during_insert == 0) begin
      fail("no insert moved an entry under lookup traffic");
    end
    sweep_resident();
  endtask

  task automatic test_backpressure();
    stream_on = 1'b1;
    for (int phase = 0; phase < 6; phase++) begin
      in_rate = $urandom_range(30, 100);
      out_ready_rate = $urandom_range(10, 90);
      $display("backpressure: phase %0d, input %0d%%, output ready %0d%%, %0d entries", phase,
               in_rate, out_ready_rate, resident_keys.size());
      random_commands(1500, 15, 5, 9000);

      // Stall the output completely for a while
      out_ready_rate = 0;
      repeat ($urandom_range(50, 400)) @(posedge clk);
    end
    out_ready_rate = 70;
    sweep_resident();
  endtask

  task automatic test_reset();
    stream_on = 1'b1;
    in_rate = 80;
    out_ready_rate = 70;
    for (int round = 0; round < 3; round++) begin
      $display("reset: round %0d", round);
      reset_under_traffic(1000 + 1500 * round);
    end
    random_commands(500, 20, 5, 2000);
    sweep_resident();
  endtask

  initial begin
    in_if.valid = 1'b0;
    in_if.desc = '0;
    out_if.ready = 1'b0;
    cmd_if.req_valid = 1'b0;
    cmd_if.req_delete = 1'b0;
    cmd_if.req_tenant = '0;
    cmd_if.req_spi = '0;
    cmd_if.req_sa = '0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "directed";
    end
    void'($value$plusargs("max_cycles=%d", max_cycles));
    $display("tb_spi_lookup: test %s", test_name);

    apply_reset(4);
    wait_ready();
    $display("reset: tables clear at cycle %0d", cycle);

    case (test_name)
      "directed": test_directed();
      "move_visibility": test_move_visibility();
      "backpressure": test_backpressure();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    stream_on = 1'b0;
    wait_drained();
    $display("%s: %0d lookups checked (%0d hits, %0d misses), %0d pass-through, %0d commands",
             test_name, lookups_checked, hits, misses, passes_checked, cmds_completed);
    $display("%s: longest command %0d cycles, %0d table full, %0d early transfers", test_name,
             max_cmd_cycles, table_full_count, early_transfers);
    if (lookups_checked == 0 || hits == 0 || misses == 0) begin
      fail("scoreboard saw no hits or no misses");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
