// Top-level cover points

package tb_top_cover_pkg;
  import mcx_pkg::*;

  covergroup delivered_cg(string name) with function sample (
      int suite_code,
      int mode_code,
      bit outer_v6,
      bit natt,
      int tags,
      int remainder
  );
    option.per_instance = 1;
    option.name = name;
    suite: coverpoint suite_code {
      bins gcm128 = {SUITE_GCM128};
      bins gcm256 = {SUITE_GCM256};
      bins gmac128 = {SUITE_GMAC128};
      bins gmac256 = {SUITE_GMAC256};
      bins chacha = {SUITE_CHACHA};
    }
    mode: coverpoint mode_code {
      bins tunnel4 = {MODE_TUNNEL4};
      bins tunnel6 = {MODE_TUNNEL6};
      bins transport = {MODE_TRANSPORT};
    }
    outer: coverpoint outer_v6 {bins ipv4 = {0}; bins ipv6 = {1};}
    udp: coverpoint natt {bins off = {0}; bins on = {1};}
    vlan_tags: coverpoint tags {bins zero = {0}; bins one = {1}; bins two = {2};}
    inner_mod16: coverpoint remainder {bins r[16] = {[0 : 15]};}
  endgroup

  covergroup reason_cg(string name) with function sample (int code);
    option.per_instance = 1;
    option.name = name;
    reason: coverpoint code {bins code[] = {[0 : 15]};}
  endgroup

  covergroup host_status_cg with function sample (int code);
    status: coverpoint code {
      bins decrypted = {HOST_STATUS_DECRYPTED};
      bins bypass = {HOST_STATUS_BYPASS};
      bins exc_null_sa = {HOST_STATUS_EXC_NULL_SA};
      bins exc_non_esp = {HOST_STATUS_EXC_NON_ESP};
      bins exc_ike = {HOST_STATUS_EXC_IKE};
      bins exc_outbound = {HOST_STATUS_EXC_OUTBOUND};
    }
  endgroup

  covergroup reset_open_cg with function sample (int port_code);
    port: coverpoint port_code {
      bins host_in = {0};
      bins net_in = {1};
      bins net_out = {2};
      bins host_out = {3};
    }
  endgroup

  covergroup net_out_frame_cg with function sample (bit cut_through, bit held);
    kind: coverpoint {cut_through, held} {
      bins stored_free = {2'b00};
      bins stored_held = {2'b01};
      bins cut_through_free = {2'b10};
      bins cut_through_held = {2'b11};
    }
  endgroup

  covergroup lane_suite_cg with function sample (bit previous_chacha, bit chacha);
    order: coverpoint {previous_chacha, chacha} {
      bins aes_after_aes = {2'b00};
      bins chacha_after_aes = {2'b01};
      bins aes_after_chacha = {2'b10};
      bins chacha_after_chacha = {2'b11};
    }
  endgroup

  covergroup command_cg with function sample (int opcode_code, int status_code);
    opcode: coverpoint opcode_code {
      bins nop = {OP_NOP};
      bins sa_add = {OP_SA_ADD};
      bins sa_update = {OP_SA_UPDATE};
      bins sa_delete = {OP_SA_DELETE};
      bins tenant_set = {OP_TENANT_SET};
      bins stats_read = {OP_STATS_READ};
      bins flush = {OP_FLUSH};
      bins other = default;
    }
    status: coverpoint status_code {bins code[] = {[STATUS_OK : STATUS_UNSUPPORTED]};}
    opcode_status: cross opcode, status;
  endgroup

  covergroup mem_error_cg with function sample (int dir_code, int access_code);
    access: coverpoint {dir_code[0], access_code[1:0]} {
      bins fill_out = {3'b001};
      bins lease_out = {3'b010};
      bins write_back_out = {3'b011};
      bins fill_in = {3'b101};
      bins write_back_in = {3'b111};
    }
  endgroup

  // Name a bin after an enum
  function automatic string short_name(string name, string prefix);
    return name.substr(prefix.len(), name.len() - 1).tolower();
  endfunction

  // Count bins beside the covergroups
  // The simulator gives no per-bin counts through the covergroup API, so the report uses these.
  class coverage_c;
    delivered_cg delivered[2];
    reason_cg ingress[2];
    reason_cg drop[2];
    host_status_cg host_status;
    reset_open_cg reset_open;
    net_out_frame_cg net_out_frame;
    lane_suite_cg lane_suite;
    command_cg command;
    mem_error_cg mem_error;

    int unsigned hits[string];
    string planned[$];
    int unsigned unplanned;

    function new();
      string suffix[2] = '{"out", "in"};
      foreach (suffix[dir]) begin
        delivered[dir] = new({"delivered_", suffix[dir]});
        ingress[dir] = new({"ingress_", suffix[dir]});
        drop[dir] = new({"drop_", suffix[dir]});
      end
      host_status = new();
      reset_open = new();
      net_out_frame = new();
      lane_suite = new();
      command = new();
      mem_error = new();
      plan_bins();
    endfunction

    function void plan(string group, string point, string names[$]);
      foreach (names[i]) begin
        string key = {group, ".", point, ".", names[i]};
        planned.push_back(key);
        hits[key] = 0;
      end
    endfunction

    // Plan every bin
    function void plan_bins();
      string suffix[2] = '{"out", "in"};
      string remainders[$];
      string drop_bins[2][$];
      string status_bins[$];
      string pairs[$];
      for (int i = 0; i < 16; i++) remainders.push_back($sformatf("r%0d", i));
      drop_bins[DIR_OUT] = '{"policy", "default", "ownership", "sa_invalid", "hard_life",
                             "seq_overflow", "flushed"};
      drop_bins[DIR_IN] = '{"default", "unknown_spi", "dst_mismatch", "sa_invalid", "hard_life",
                            "replay", "icv", "padding", "flushed"};
      foreach (suffix[dir]) begin
        string group = {"delivered_", suffix[dir]};
        plan(group, "suite", '{"gcm128", "gcm256", "gmac128", "gmac256", "chacha"});
        plan(group, "mode", '{"tunnel4", "tunnel6", "transport"});
        plan(group, "outer", '{"ipv4", "ipv6"});
        plan(group, "udp", '{"off", "on"});
        plan(group, "vlan_tags", '{"zero", "one", "two"});
        plan(group, "inner_mod16", remainders);
      end

      // Outbound UDP checksums are never checked, so UDP_CSUM is inbound only
      plan("ingress_out", "reason", '{"ok", "mac_error", "malformed", "window", "ipv4_csum",
                                      "buf_full"});
      plan("ingress_in", "reason", '{"ok", "mac_error", "malformed", "window", "ipv4_csum",
                                     "udp_csum", "buf_full"});
      foreach (suffix[dir]) plan({"drop_", suffix[dir]}, "reason", drop_bins[dir]);
      plan("host_status", "status", '{"decrypted", "bypass", "exc_null_sa", "exc_non_esp",
                                      "exc_ike", "exc_outbound"});
      plan("reset_open", "port", '{"host_in", "net_in", "net_out", "host_out"});
      plan("net_out_frame", "kind", '{"stored_free", "stored_held", "cut_through_free",
                                      "cut_through_held"});
      plan("lane_suite", "order", '{"aes_after_aes", "chacha_after_aes", "aes_after_chacha",
                                    "chacha_after_chacha"});

      // List statuses per opcode
      pairs = '{"nop_ok", "nop_mem_error", "sa_add_ok", "sa_add_ownership", "sa_add_table_full",
                "sa_add_dup_spi", "sa_add_bad_field", "sa_add_bad_config", "sa_add_mem_error",
                "sa_update_ok", "sa_update_ownership", "sa_update_bad_field", "sa_update_no_sa",
                "sa_update_mem_error", "sa_delete_ok", "sa_delete_ownership",
                "sa_delete_bad_field", "sa_delete_no_sa", "sa_delete_mem_error", "tenant_set_ok",
                "tenant_set_bad_field", "tenant_set_bad_config", "tenant_set_mem_error",
                "stats_read_ok", "stats_read_ownership", "stats_read_bad_field",
                "stats_read_no_sa", "stats_read_mem_error", "flush_ok", "flush_bad_field",
                "flush_mem_error", "other_bad_opcode"};
      plan("command", "opcode_status", pairs);

      // Record errors and what a blocked or lease-expired SA meets afterwards
      plan("mem_error", "access", '{"fill_out", "lease_out", "write_back_out", "fill_in",
                                    "write_back_in"});
      plan("blocked", "request", '{"packet_out", "packet_in", "sa_update", "stats_read",
                                   "sa_delete", "sa_add_bad_config", "sa_add_ok"});
      plan("lease_expiry", "kept", '{"sa_update", "refill"});
    endfunction

    function void hit(string group, string point, string name);
      string key = {group, ".", point, ".", name};
      if (hits.exists(key)) begin
        hits[key]++;
      end else begin
        unplanned++;
        $display("cover: %s is outside the planned bins", key);
      end
    endfunction

    // Sample functions
    function void sample_delivered(int dir, int suite_code, int mode_code, bit outer_v6, bit natt,
                                   int tags, int remainder);
      string group;
      suite_e suite_value;
      mode_e mode_value;
      string tag_names[3] = '{"zero", "one", "two"};
      group = dir == DIR_IN ? "delivered_in" : "delivered_out";
      suite_value = suite_e'(suite_code);
      mode_value = mode_e'(mode_code);
      delivered[dir].sample(suite_code, mode_code, outer_v6, natt, tags, remainder);
      hit(group, "suite", short_name(suite_value.name(), "SUITE_"));
      hit(group, "mode", short_name(mode_value.name(), "MODE_"));
      hit(group, "outer", outer_v6 ? "ipv6" : "ipv4");
      hit(group, "udp", natt ? "on" : "off");
      hit(group, "vlan_tags", tags <= 2 ? tag_names[tags] : $sformatf("%0d", tags));
      hit(group, "inner_mod16", $sformatf("r%0d", remainder));
    endfunction

    function void sample_ingress(int dir, int reason);
      ingress_reason_e value;
      value = ingress_reason_e'(reason);
      ingress[dir].sample(reason);
      hit(dir == DIR_IN ? "ingress_in" : "ingress_out", "reason",
          short_name(value.name(), "INGRESS_"));
    endfunction

    function void sample_drop(int dir, int reason);
      drop_reason_e value;
      value = drop_reason_e'(reason);
      drop[dir].sample(reason);
      hit(dir == DIR_IN ? "drop_in" : "drop_out", "reason", short_name(value.name(), "DROP_"));
    endfunction

    function void sample_host_status(int status);
      host_status_e value;
      value = host_status_e'(status);
      host_status.sample(status);
      hit("host_status", "status", short_name(value.name(), "HOST_STATUS_"));
    endfunction

    function void sample_reset_open(int port);
      string names[4] = '{"host_in", "net_in", "net_out", "host_out"};
      reset_open.sample(port);
      hit("reset_open", "port", names[port]);
    endfunction

    function void sample_net_out_frame(bit cut_through, bit held);
      net_out_frame.sample(cut_through, held);
      hit("net_out_frame", "kind", {cut_through ? "cut_through" : "stored", held ? "_held" : "_free"});
    endfunction

    // Suite of a lane's job against the job the lane took before it
    function void sample_lane_suite(bit previous_chacha, bit chacha);
      lane_suite.sample(previous_chacha, chacha);
      hit("lane_suite", "order", {chacha ? "chacha" : "aes", "_after_", previous_chacha ? "chacha" : "aes"});
    endfunction

    function void sample_command(int opcode, int status);
      opcode_e opcode_value;
      cmd_status_e status_value;
      string opcode_name;
      opcode_value = opcode_e'(opcode);
      status_value = cmd_status_e'(status);
      opcode_name = opcode <= OP_FLUSH ? short_name(opcode_value.name(), "OP_") : "other";
      command.sample(opcode, status);
      hit("command", "opcode_status", {opcode_name, "_", short_name(status_value.name(), "STATUS_")});
    endfunction

    function void sample_mem_error(int dir, int access);
      string names[4] = '{"", "fill", "lease", "write_back"};
      mem_error.sample(dir, access);
      hit("mem_error", "access", {names[access & 3], dir == DIR_IN ? "_in" : "_out"});
    endfunction

    // Blocked SA bins are counted only, because their requests share no common value
    function void sample_blocked(string request);
      hit("blocked", "request", request);
    endfunction

    function void sample_lease_expiry(string step);
      hit("lease_expiry", "kept", step);
    endfunction

    // Write one line per bin
    function void write(string path);
      int fd;
      int covered;
      fd = $fopen(path, "w");
      if (fd == 0) begin
        $display("ERROR cover: cannot write %s", path);
        return;
      end
      covered = 0;
      foreach (planned[i]) begin
        $fdisplay(fd, "cover %s %0d", planned[i], hits[planned[i]]);
        if (hits[planned[i]] > 0) covered++;
      end
      $fclose(fd);
      $display("cover: %0d of %0d planned bins hit, written to %s", covered, planned.size(), path);
    endfunction
  endclass

  coverage_c coverage = new();
endpackage
