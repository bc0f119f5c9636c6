// Top-level testbench classes

package tb_top_pkg;
  import mcx_pkg::*;
  import tb_top_cover_pkg::coverage;

  typedef byte unsigned byte_q_t[$];

  localparam int PORT_HOST_IN = 0;
  localparam int PORT_NET_IN = 1;
  localparam int PORT_NET_OUT = 2;
  localparam int PORT_HOST_OUT = 3;

  longint unsigned cycle = 0;
  int unsigned error_count = 0;

  // Lease ends that host memory acknowledged, by SA index
  longint unsigned lease_acked[int];
  bit lease_check;

  // Lease writes awaiting their response, and numbers sent near a lease end while one was waiting
  localparam int LEASE_END_MARGIN = 16;
  int lease_open[int];
  int lease_near_end;
  longint lease_closest = -1;

  // Lanes holding a job of each SA in the current cycle, by lane_sa_name
  int lanes_holding[string];

  function automatic string lane_sa_name(int dir, longint unsigned spi);
    return $sformatf("%s spi 0x%08h", dir == DIR_IN ? "inbound" : "outbound", spi[31:0]);
  endfunction

  function automatic void fail(string message);
    error_count++;
    $display("ERROR [%0d] %s", cycle, message);
  endfunction

  function automatic string ingress_name(int reason);
    ingress_reason_e value;
    value = ingress_reason_e'(reason);
    return value.name();
  endfunction

  function automatic string drop_name(int reason);
    drop_reason_e value;
    value = drop_reason_e'(reason);
    return value.name();
  endfunction

  function automatic longint unsigned spi_key(int tenant, longint unsigned spi);
    return (longint'(tenant) << 32) | (spi & 'hffff_ffff);
  endfunction

  function automatic int hex_nibble(byte character);
    if (character >= "0" && character <= "9") return character - "0";
    if (character >= "a" && character <= "f") return character - "a" + 10;
    if (character >= "A" && character <= "F") return character - "A" + 10;
    return 0;
  endfunction

  function automatic void hex_to_bytes(string text, ref byte_q_t bytes);
    bytes.delete();
    for (int i = 0; i + 1 < text.len(); i += 2) begin
      bytes.push_back(byte'((hex_nibble(text[i]) << 4) | hex_nibble(text[i+1])));
    end
  endfunction

  function automatic string bytes_diff(const ref byte_q_t seen, const ref byte_q_t expected);
    int first;
    first = -1;
    for (int i = 0; i < seen.size() && i < expected.size(); i++) begin
      if (seen[i] != expected[i]) begin
        first = i;
        break;
      end
    end
    if (first < 0 && seen.size() == expected.size()) return "equal";
    if (first < 0) first = seen.size() < expected.size() ? seen.size() : expected.size();
    return $sformatf(
        "length %0d expected %0d, first difference at byte %0d (%02x expected %02x)",
        seen.size(),
        expected.size(),
        first,
        first < seen.size() ? seen[first] : 0,
        first < expected.size() ? expected[first] : 0
    );
  endfunction

  // Place one beat of a frame on the bus lanes
  function automatic void pack_beat(const ref byte_q_t bytes, input int beat,
                                    output logic [511:0] data, output logic [63:0] keep);
    data = '0;
    keep = '0;
    for (int i = 0; i < 64 && beat * 64 + i < bytes.size(); i++) begin
      data[8*i+:8] = bytes[beat*64+i];
      keep[i] = 1;
    end
  endfunction

  // Skip Ethernet and VLAN tags
  function automatic int l3_offset(const ref byte_q_t data, output int ether_type, output int tags);
    int offset;
    offset = 12;
    tags = 0;
    ether_type = {data[offset], data[offset+1]};
    while (ether_type == 'h8100 || ether_type == 'h88a8) begin
      offset += 4;
      tags++;
      ether_type = {data[offset], data[offset+1]};
    end
    return offset + 2;
  endfunction

  // Find the ESP header of a frame by its outer headers
  function automatic bit esp_fields(const ref byte_q_t data, output longint unsigned spi,
                                    output longint unsigned seq);
    int offset;
    int ether_type;
    int proto;
    int tags;
    spi = 0;
    seq = 0;
    offset = l3_offset(data, ether_type, tags);
    if (ether_type == 'h0800) begin
      proto = data[offset+9];
      offset += 4 * (data[offset] & 'hf);
    end else if (ether_type == 'h86dd) begin
      proto = data[offset+6];
      offset += 40;

      // Step over hop-by-hop, routing, fragment and destination options headers
      while (proto inside {0, 43, 44, 60} && offset + 8 <= data.size()) begin
        int length;
        length = proto == 44 ? 8 : 8 * (data[offset+1] + 1);
        proto = data[offset];
        offset += length;
      end
    end else begin
      return 0;
    end
    if (offset + 8 > data.size()) return 0;
    if (proto == 17 && {data[offset+2], data[offset+3]} == NATT_PORT) begin
      offset += 8;
      proto = 50;
    end
    if (proto != 50 || offset + 8 > data.size()) return 0;
    spi = {data[offset], data[offset+1], data[offset+2], data[offset+3]};
    seq = {data[offset+4], data[offset+5], data[offset+6], data[offset+7]};
    return 1;
  endfunction

  // Measure tags and encrypted length
  function automatic void inner_shape(const ref byte_q_t data, input bit transport,
                                      output int tags, output int length);
    int offset;
    int ether_type;
    length = 0;
    offset = l3_offset(data, ether_type, tags);
    if (ether_type == 'h0800) begin
      length = {data[offset+2], data[offset+3]};
      if (transport) length -= 4 * (data[offset] & 'hf);
    end else if (ether_type == 'h86dd) begin
      length = {data[offset+4], data[offset+5]};
      if (!transport) length += 40;
    end
  endfunction

  class frame_c;
    int number;
    int phase;
    int port;
    int tenant;
    int sa;
    int sa_valid;
    int policy;
    int error_sof;
    int error_last;
    int truncate_beats;
    int l3;
    int fragment;
    int esp;
    int ike;
    int malformed;
    int window;
    int ipv4_bad;
    int udp_bad;
    longint unsigned spi;
    longint unsigned seq;
    int icv_bad;
    int pad_bad;
    int proto;
    int sport;
    int dport;
    longint unsigned gen_seq;
    int hold;
    bit pushed;
    byte unsigned src[16];
    byte unsigned dst[16];
    byte_q_t data;
    byte_q_t expected;
    byte_q_t expected_alt;
    bit accepted;
    bit flushed;
    longint first_offer;
    longint first_accept;
    longint last_accept;
    int mem_group;
    int mem_drop;
  endclass

  class sa_c;
    int phase;
    int index;
    int tenant;
    int dir;
    int suite;
    int mode;
    int natt;
    int esn;
    int window;
    longint unsigned spi;
    longint unsigned salt;
    int udp_src;
    int udp_dst;
    int ttl;
    int dscp;
    int outer_v6;
    longint unsigned life[4];
    byte_q_t key;
    byte_q_t salt_bytes;
    byte unsigned tunnel_src[16];
    byte unsigned tunnel_dst[16];

    // Model state
    bit installed;
    bit expired;
    bit lease_expired;
    bit soft_raised;
    longint unsigned next_seq;
    longint unsigned top;
    bit bitmap[longint unsigned];
    longint unsigned life_bytes;
    longint unsigned life_packets;
    longint unsigned sent_packets;
    longint unsigned sent_bytes;
    longint unsigned drops[DROP_REASONS];
    bit delivered[longint unsigned];
    longint unsigned last_seq_seen;

    function void clear_state();
      installed = 0;
      expired = 0;
      lease_expired = 0;
      soft_raised = 0;
      next_seq = 1;
      top = 0;
      bitmap.delete();
      life_bytes = 0;
      life_packets = 0;
      sent_packets = 0;
      sent_bytes = 0;
      foreach (drops[i]) drops[i] = 0;
      delivered.delete();
      last_seq_seen = 0;
    endfunction
  endclass

  class event_c;
    int kind;
    int tenant;
    int sa;
    int proto;
    int reason;
    int src_port;
    int dst_port;
    longint unsigned count;
    byte unsigned src[16];
    byte unsigned dst[16];
    longint slot = -1;
    bit failed;
    longint raised_at = -1;
    longint first_at = -1;

    function string text();
      return $sformatf("type %0d tenant %0d sa %0d proto %0d reason %0d ports %0d/%0d count %0d",
                       kind, tenant, sa, proto, reason, src_port, dst_port, count);
    endfunction

    function bit same(event_c other);
      if (kind != other.kind || tenant != other.tenant || sa != other.sa) return 0;
      if (kind == EVT_MEM_ERROR) return reason == other.reason;
      return kind != EVT_NULL_SA || (proto == other.proto && src_port == other.src_port &&
                                     dst_port == other.dst_port && src == other.src &&
                                     dst == other.dst);
    endfunction

    // Ordering key of a record
    function string key();
      return kind == EVT_NULL_SA ? $sformatf("tenant %0d", tenant) :
          $sformatf("tenant %0d sa %0d", tenant, sa);
    endfunction
  endclass

  // Decode one event record
  function automatic event_c parse_event(byte unsigned bytes[64]);
    event_c item = new();
    item.kind = bytes[EVT_OFF_TYPE];
    item.tenant = bytes[EVT_OFF_TENANT];
    item.sa = bytes[EVT_OFF_SA] | (bytes[EVT_OFF_SA+1] << 8);
    item.proto = bytes[EVT_OFF_PROTO];
    item.reason = bytes[EVT_OFF_REASON];
    item.src_port = bytes[EVT_OFF_SRC_PORT] | (bytes[EVT_OFF_SRC_PORT+1] << 8);
    item.dst_port = bytes[EVT_OFF_DST_PORT] | (bytes[EVT_OFF_DST_PORT+1] << 8);
    item.count = 0;
    for (int i = 3; i >= 0; i--) item.count = (item.count << 8) | bytes[EVT_OFF_COUNT+i];
    for (int i = 0; i < 16; i++) begin
      item.src[i] = bytes[EVT_OFF_SRC_ADDR+i];
      item.dst[i] = bytes[EVT_OFF_DST_ADDR+i];
    end
    return item;
  endfunction

  class tenant_c;
    int number;
    int phase;
    int weight;
    int default_action;
    int sa_base;
    int sa_count;
    int mshr_cap = 8;
    int occupancy_cap = 256;
    int buf_min = 96;
    bit buf_min_split;
    int buf_quota = 600;
    bit loose;
    int rate_enable;
    int rate;
    int burst;
  endclass

  localparam int UPDATE_PHASE = -1;
  localparam int HOLD_DRAIN = 1;
  localparam int HOLD_COMMANDS = 2;
  localparam int HOLD_PHASE = 3;
  localparam int HOLD_QUIET = 4;
  localparam int RESERVE_PAGES = 32;
  localparam int HOLD_CONSUME = 5;

  class command_c;
    string kind;
    int phase;
    int tenant;
    int sa;
    int after_frame;
  endclass

  // Expected egress frame
  class expect_c;
    int port;
    string key;
    int number;
    int tenant;
    int sa;
    int sa_valid;
    int status;
    longint unsigned seq;
    byte_q_t data;
    byte_q_t alt;
    sa_c protected_by;
    int tags;
    int remainder;

    function bit fits(const ref byte_q_t seen);
      if (bytes_diff(seen, data) == "equal") return 1;
      return alt.size() > 0 && bytes_diff(seen, alt) == "equal";
    endfunction
  endclass

  // Scenario file from the generator
  class scenario_c;
    tenant_c tenants[$];
    sa_c sas[$];
    command_c commands[$];
    frame_c frames[$];
    longint unsigned seq_starts[int];

    function bit load(string path);
      int fd;
      string tag;
      string text;
      int count;
      int wanted;
      bit ended;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open %s", path));
        return 0;
      end
      ended = 0;
      forever begin
        count = $fscanf(fd, "%s", tag);
        if (count != 1) break;
        if (tag == "END") begin
          ended = 1;
          break;
        end
        wanted = 0;
        if (tag == "TENANT") begin
          tenant_c tenant = new();
          count = $fscanf(fd, "%d %d %d %d %d %d", tenant.phase, tenant.number, tenant.weight,
                          tenant.default_action, tenant.sa_base, tenant.sa_count);
          wanted = 6;
          tenants.push_back(tenant);
        end else if (tag == "LIMITS") begin
          int phase;
          int number;
          int mshr_cap;
          int occupancy_cap;
          int buf_min;
          int buf_quota;
          int loose;
          int buf_min_split;
          count = $fscanf(fd, "%d %d %d %d %d %d %d %d", phase, number, mshr_cap, occupancy_cap,
                          buf_min, buf_quota, loose, buf_min_split);
          wanted = 8;
          foreach (tenants[i]) begin
            if (tenants[i].phase == phase && tenants[i].number == number) begin
              tenants[i].mshr_cap = mshr_cap;
              tenants[i].occupancy_cap = occupancy_cap;
              tenants[i].buf_min = buf_min;
              tenants[i].buf_min_split = buf_min_split != 0;
              tenants[i].buf_quota = buf_quota;
              tenants[i].loose = loose;
            end
          end
        end else if (tag == "RATE") begin
          int phase;
          int number;
          int rate;
          int burst;
          count = $fscanf(fd, "%d %d %d %d", phase, number, rate, burst);
          wanted = 4;
          foreach (tenants[i]) begin
            if (tenants[i].phase == phase && tenants[i].number == number) begin
              tenants[i].rate_enable = 1;
              tenants[i].rate = rate;
              tenants[i].burst = burst;
            end
          end
        end else if (tag == "FLUSHED") begin
          int number;
          count = $fscanf(fd, "%d", number);
          wanted = 1;
          if (count == 1 && number >= 0 && number < frames.size()) frames[number].flushed = 1;
          else count = -1;
        end else if (tag == "SA") begin
          sa_c sa = new();
          string key;
          string salt;
          string source;
          string destination;
          byte_q_t bytes;
          wanted = 24;
          count = $fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s %s %s %s",
              sa.phase,
              sa.index,
              sa.tenant,
              sa.dir,
              sa.suite,
              sa.mode,
              sa.natt,
              sa.esn,
              sa.window,
              sa.spi,
              sa.salt,
              sa.udp_src,
              sa.udp_dst,
              sa.ttl,
              sa.dscp,
              sa.outer_v6,
              sa.life[0],
              sa.life[1],
              sa.life[2],
              sa.life[3],
              key,
              salt,
              source,
              destination
          );
          hex_to_bytes(key, sa.key);
          hex_to_bytes(salt, sa.salt_bytes);
          hex_to_bytes(source, bytes);
          foreach (sa.tunnel_src[i]) sa.tunnel_src[i] = bytes[i];
          hex_to_bytes(destination, bytes);
          foreach (sa.tunnel_dst[i]) sa.tunnel_dst[i] = bytes[i];
          sa.clear_state();
          sas.push_back(sa);
        end else if (tag == "SEQ") begin
          int index;
          longint unsigned start;
          count = $fscanf(fd, "%d %h", index, start);
          wanted = 2;
          seq_starts[index] = start;
        end else if (tag == "CMD") begin
          command_c command = new();
          count = $fscanf(fd, "%s %d %d %d %d", command.kind, command.phase, command.tenant,
                          command.sa, command.after_frame);
          wanted = 5;
          commands.push_back(command);
        end else if (tag == "FRAME") begin
          frame_c frame = new();
          string source;
          string destination;
          string data;
          int length;
          byte_q_t bytes;
          wanted = 31;
          count = $fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %s %s %s",
              frame.number,
              frame.phase,
              frame.port,
              frame.tenant,
              frame.sa,
              frame.sa_valid,
              frame.policy,
              frame.error_sof,
              frame.error_last,
              frame.truncate_beats,
              frame.l3,
              frame.fragment,
              frame.esp,
              frame.ike,
              frame.malformed,
              frame.window,
              frame.ipv4_bad,
              frame.udp_bad,
              frame.spi,
              frame.seq,
              frame.icv_bad,
              frame.pad_bad,
              frame.proto,
              frame.sport,
              frame.dport,
              frame.gen_seq,
              frame.hold,
              length,
              source,
              destination,
              data
          );
          hex_to_bytes(source, bytes);
          foreach (frame.src[i]) frame.src[i] = bytes[i];
          hex_to_bytes(destination, bytes);
          foreach (frame.dst[i]) frame.dst[i] = bytes[i];
          hex_to_bytes(data, frame.data);
          if (frame.data.size() != length) fail($sformatf("frame %0d: bad length", frame.number));
          if (frame.number != frames.size())
            fail($sformatf("frame %0d in the place of frame %0d", frame.number, frames.size()));
          frames.push_back(frame);
        end else if (tag == "EXPECT") begin
          int number;
          count = $fscanf(fd, "%d %s", number, text);
          wanted = 2;
          if (count == 2 && number >= 0 && number < frames.size())
            hex_to_bytes(text, frames[number].expected);
          else count = -1;
        end else if (tag == "MEMERR") begin
          int number;
          int group;
          int drop;
          count = $fscanf(fd, "%d %d %d", number, group, drop);
          wanted = 3;
          if (count == 3 && number >= 0 && number < frames.size()) begin
            frames[number].mem_group = group;
            frames[number].mem_drop = drop;
          end else begin
            count = -1;
          end
        end else if (tag == "ALTEXPECT") begin
          int number;
          count = $fscanf(fd, "%d %s", number, text);
          wanted = 2;
          if (count == 2 && number >= 0 && number < frames.size())
            hex_to_bytes(text, frames[number].expected_alt);
          else count = -1;
        end else begin
          fail($sformatf("unknown record %s in %s", tag, path));
          break;
        end
        if (count != wanted) begin
          fail($sformatf("malformed %s record in %s: %0d of %0d fields read", tag, path, count, wanted));
          break;
        end
      end
      $fclose(fd);
      if (!ended) fail($sformatf("%s ends without END", path));
      if (frames.size() == 0) fail($sformatf("%s holds no frame", path));
      return error_count == 0;
    endfunction
  endclass

  // Egress matching and invariants
  class scoreboard_c;
    expect_c queues[string][$];
    int pending;
    int matched;
    int last_matched;
    int lost_at_reset;
    longint unsigned last_out_seq[longint unsigned];
    bit delivered_seq[string];
    int out_sa_by_spi[longint unsigned];
    longint first_beat[int];
    longint last_beat[int];
    int out_bytes[int];
    int loose_length[longint unsigned];
    int loose_tenant[longint unsigned];
    int loose_frames[int];
    longint unsigned loose_bytes[int];
    int loose_by_spi[longint unsigned];
    byte_q_t loose_in[int][$];
    longint unsigned loose_in_spi[int];
    int loose_frames_in[int];
    longint unsigned loose_bytes_in[int];
    longint unsigned loose_sa_bytes[longint unsigned];
    int expected_total;

    // Sequence numbers of the decrypted frames the model expects, by SA and content
    longint unsigned decrypted_seqs[string][$];

    function string content_key(int sa, const ref byte_q_t data);
      longint unsigned hash;
      hash = 64'hcbf2_9ce4_8422_2325;
      foreach (data[i]) hash = (hash ^ data[i]) * 64'h0000_0100_0000_01b3;
      return $sformatf("%0d:%0d:%h", sa, data.size(), hash);
    endfunction

    function void expect_frame(expect_c entry);
      queues[entry.key].push_back(entry);
      pending++;
      expected_total++;
      if (entry.port == PORT_HOST_OUT && entry.status == HOST_STATUS_DECRYPTED) begin
        longint unsigned seqs[$];
        string content;
        content = content_key(entry.sa, entry.data);

        // Append through a copy, as for the loose queues
        if (decrypted_seqs.exists(content)) seqs = decrypted_seqs[content];
        seqs.push_back(entry.seq);
        decrypted_seqs[content] = seqs;
      end
    endfunction

    // Find the number of a decrypted frame from its content and fail if it was delivered before
    function void check_replay(const ref byte_q_t data, input int sa);
      longint unsigned seqs[$];
      string content;
      content = content_key(sa, data);
      if (!decrypted_seqs.exists(content)) return;
      seqs = decrypted_seqs[content];
      foreach (seqs[i]) begin
        string replay_key;
        replay_key = $sformatf("%0d:%0d", sa, seqs[i]);
        if (!delivered_seq.exists(replay_key)) begin
          delivered_seq[replay_key] = 1;
          return;
        end
      end
      fail($sformatf("SA %0d delivered sequence %0d twice", sa, seqs[0]));
    endfunction

    // A reset loses every frame inside the engine
    function void reset();
      foreach (queues[key]) begin
        lost_at_reset += queues[key].size();
        queues[key].delete();
      end
      pending = 0;
      last_out_seq.delete();
      out_sa_by_spi.delete();
      decrypted_seqs.delete();
      delivered_seq.delete();
    endfunction

    function void observe(int port, const ref byte_q_t data, input int tenant, input int sa,
                          input int sa_valid, input int status, input longint first_cycle);
      string key;
      longint unsigned spi;
      longint unsigned seq;
      bit is_esp;
      expect_c head;
      is_esp = 0;
      last_matched = -1;
      if (port == PORT_NET_OUT) begin
        is_esp = esp_fields(data, spi, seq);
        if (is_esp && out_sa_by_spi.exists(spi)) key = $sformatf("sa%0d", out_sa_by_spi[spi]);
        else key = $sformatf("t%0do", tenant);
      end else if (status == HOST_STATUS_DECRYPTED) begin
        key = $sformatf("sa%0d", sa);
      end else if (status == HOST_STATUS_EXC_NULL_SA || status == HOST_STATUS_EXC_OUTBOUND) begin
        key = $sformatf("x%0do", tenant);
      end else begin
        key = $sformatf("x%0di", tenant);
      end

      if (port == PORT_NET_OUT && is_esp && loose_length.exists(spi)) begin
        observe_loose(data, tenant, spi, seq);
        return;
      end
      if (port == PORT_HOST_OUT && status == HOST_STATUS_DECRYPTED && loose_in.exists(sa)) begin
        observe_loose_in(data, tenant, sa, sa_valid);
        return;
      end

      // Outbound sequence numbers rise by one per SA
      if (port == PORT_NET_OUT && is_esp && out_sa_by_spi.exists(spi)) begin
        longint unsigned last;
        last = last_out_seq.exists(spi) ? last_out_seq[spi] : 0;
        if (seq != ((last + 1) & 'hffff_ffff))
          fail($sformatf("net_out SPI %08x: sequence %0d follows %0d", spi, seq, last));
        last_out_seq[spi] = seq;
        if (lease_check) check_lease(out_sa_by_spi[spi], seq);
      end

      if (port == PORT_HOST_OUT && status == HOST_STATUS_DECRYPTED) check_replay(data, sa);

      if (!queues.exists(key) || queues[key].size() == 0) begin
        fail($sformatf("%s frame of %0d bytes on key %s that no packet should produce (tenant %0d status %0d)",
                       port == PORT_NET_OUT ? "net_out" : "host_out", data.size(), key, tenant,
                       status));
        return;
      end
      head = queues[key][0];
      if (!head.fits(data)) begin
        for (int i = 1; i < queues[key].size(); i++) begin
          if (queues[key][i].fits(data)) begin
            fail($sformatf("%s: frame %0d left before frame %0d of the same flow", key,
                           queues[key][i].number, head.number));
            queues[key].delete(i);
            pending--;
            return;
          end
        end
        fail($sformatf("%s: frame %0d differs: %s", key, head.number, bytes_diff(data, head.data)));
        void'(queues[key].pop_front());
        pending--;
        return;
      end
      void'(queues[key].pop_front());
      pending--;
      matched++;
      last_matched = head.number;
      first_beat[head.number] = first_cycle;
      last_beat[head.number] = cycle;
      out_bytes[head.number] = data.size();
      if (head.protected_by != null)
        coverage.sample_delivered(port == PORT_NET_OUT ? DIR_OUT : DIR_IN,
                                  head.protected_by.suite, head.protected_by.mode,
                                  head.protected_by.outer_v6, head.protected_by.natt, head.tags,
                                  head.remainder);
      if (port == PORT_HOST_OUT) begin
        // The sa field is zero whenever sa_valid is clear
        if (tenant != head.tenant || status != head.status || sa_valid != head.sa_valid ||
            sa != (head.sa_valid ? head.sa : 0))
          fail($sformatf("%s: frame %0d sideband tenant %0d sa %0d/%0d status %0d, expected %0d %0d/%0d %0d",
                         key, head.number, tenant, sa, sa_valid, status, head.tenant,
                         head.sa_valid ? head.sa : 0, head.sa_valid, head.status));
      end else if (tenant != head.tenant) begin
        fail($sformatf("%s: frame %0d net_out tenant %0d, expected %0d", key, head.number, tenant,
                       head.tenant));
      end
    endfunction

    // Check a loose frame by SA, length and order
    function void observe_loose(const ref byte_q_t data, input int tenant,
                                input longint unsigned spi, input longint unsigned seq);
      longint unsigned last;
      last = last_out_seq.exists(spi) ? last_out_seq[spi] : 0;
      if (seq != last + 1)
        fail($sformatf("net_out SPI %08x: sequence %0d follows %0d", spi, seq, last));
      last_out_seq[spi] = seq;
      if (lease_check && out_sa_by_spi.exists(spi)) check_lease(out_sa_by_spi[spi], seq);
      if (tenant != loose_tenant[spi])
        fail($sformatf("net_out SPI %08x: tenant %0d, expected %0d", spi, tenant,
                       loose_tenant[spi]));
      if (data.size() != loose_length[spi])
        fail($sformatf("net_out SPI %08x: %0d bytes, expected %0d", spi, data.size(),
                       loose_length[spi]));
      if (!loose_frames.exists(tenant)) begin
        loose_frames[tenant] = 0;
        loose_bytes[tenant] = 0;
      end
      if (!loose_by_spi.exists(spi)) loose_by_spi[spi] = 0;
      loose_frames[tenant]++;
      loose_bytes[tenant] += data.size();
      loose_by_spi[spi]++;
      if (!loose_sa_bytes.exists(spi)) loose_sa_bytes[spi] = 0;
      loose_sa_bytes[spi] += data.size();
    endfunction

    // Match a loose inbound frame with a later frame of its SA, skipping those lost at ingress
    function void observe_loose_in(const ref byte_q_t data, input int tenant, input int sa,
                                   input int sa_valid);
      longint unsigned spi;
      byte_q_t candidate;
      spi = loose_in_spi[sa];
      // Copy each candidate, because an element of a nested queue cannot pass by reference
      while (loose_in[sa].size() > 0) begin
        candidate = loose_in[sa][0];
        if (bytes_diff(data, candidate) == "equal") break;
        void'(loose_in[sa].pop_front());
      end
      if (loose_in[sa].size() == 0) begin
        fail($sformatf("host_out SA %0d: %0d-byte frame matches no later frame of the SA", sa,
                       data.size()));
        return;
      end
      void'(loose_in[sa].pop_front());
      if (tenant != loose_tenant[spi] || !sa_valid)
        fail($sformatf("host_out SA %0d: tenant %0d sa_valid %0d, expected tenant %0d", sa, tenant,
                       sa_valid, loose_tenant[spi]));
      if (!loose_frames_in.exists(tenant)) begin
        loose_frames_in[tenant] = 0;
        loose_bytes_in[tenant] = 0;
      end
      if (!loose_by_spi.exists(spi)) loose_by_spi[spi] = 0;
      if (!loose_sa_bytes.exists(spi)) loose_sa_bytes[spi] = 0;
      loose_frames_in[tenant]++;
      loose_bytes_in[tenant] += data.size();
      loose_by_spi[spi]++;
      loose_sa_bytes[spi] += data.size();
    endfunction

    // A number sent lies below the end of the last lease that memory acknowledged
    function void check_lease(int sa, longint unsigned seq);
      if (!lease_acked.exists(sa))
        fail($sformatf("SA %0d sent sequence %0d without an acknowledged lease", sa, seq));
      else if (lease_acked[sa] <= 'hffff_ffff && seq >= lease_acked[sa])
        fail($sformatf("SA %0d sent sequence %0d, past the acknowledged lease end %0d", sa, seq,
                       lease_acked[sa]));
      else if (lease_open.exists(sa) && lease_open[sa] > 0) begin
        if (lease_acked[sa] - seq <= LEASE_END_MARGIN) lease_near_end++;
        if (lease_closest < 0 || lease_acked[sa] - 1 - seq < lease_closest)
          lease_closest = lease_acked[sa] - 1 - seq;
      end
    endfunction

    // Name the frames still expected, without failing them again
    function void show_waiting(int limit);
      int shown;
      shown = 0;
      foreach (queues[key])
        for (int i = 0; i < queues[key].size() && shown < limit; i++, shown++)
          $display("  waiting on %s: frame %0d", key, queues[key][i].number);
    endfunction

    function void report_pending();
      foreach (queues[key]) begin
        for (int i = 0; i < queues[key].size(); i++) begin
          fail($sformatf("%s: frame %0d never left", key, queues[key][i].number));
        end
      end
    endfunction
  endclass

  // Reference model of which packets leave, their order, numbers, drops, counters and events
  class ref_model_c;
    scoreboard_c board;
    tenant_c tenants[int];
    sa_c sas[int];
    int spi_table[longint unsigned];
    longint unsigned ingress[2][INGRESS_REASONS];
    longint unsigned sent_packets[int][2];
    longint unsigned sent_bytes[int][2];
    longint unsigned drops[int][2][DROP_REASONS];
    event_c events[$];
    int drop_log[int][$];
    bit loose_tenant[int];
    longint unsigned loose_count[2];
    bit [1:0] drop_dirs[int];
    longint unsigned accepted[2];
    int outcome_counts[string];
    int update_state[int];

    // Blocked SA indices, and records in host memory that hold a valid SA
    // The test marks a record stored once a write-back of it has had an OKAY response.
    bit blocked[int];
    bit record_live[int];
    bit live_before_delete[int];

    function new(scoreboard_c board);
      this.board = board;
    endfunction

    function void reset();
      tenants.delete();
      foreach (sas[index]) sas[index].installed = 0;
      spi_table.delete();
      foreach (ingress[dir, reason]) ingress[dir][reason] = 0;
      sent_packets.delete();
      sent_bytes.delete();
      drops.delete();
      drop_log.delete();
      drop_dirs.delete();
      events.delete();
      blocked.delete();
      record_live.delete();
      live_before_delete.delete();
      accepted[0] = 0;
      accepted[1] = 0;
      loose_count = '{0, 0};
    endfunction

    function void touch_tenant(int tenant);
      if (!sent_packets.exists(tenant)) begin
        for (int dir = 0; dir < 2; dir++) begin
          sent_packets[tenant][dir] = 0;
          sent_bytes[tenant][dir] = 0;
          for (int reason = 0; reason < DROP_REASONS; reason++) drops[tenant][dir][reason] = 0;
        end
      end
    endfunction

    // Commands
    function int tenant_set(tenant_c tenant);
      tenants[tenant.number] = tenant;
      if (tenant.loose) loose_tenant[tenant.number] = 1;
      touch_tenant(tenant.number);
      return STATUS_OK;
    endfunction

    function bit in_range(int tenant, int sa);
      if (!tenants.exists(tenant)) return 0;
      return sa >= tenants[tenant].sa_base && sa < tenants[tenant].sa_base + tenants[tenant].sa_count;
    endfunction

    function bit is_blocked(int sa);
      return blocked.exists(sa) && blocked[sa];
    endfunction

    function bit is_live(int sa);
      return record_live.exists(sa) && record_live[sa];
    endfunction

    function void record_stored(int sa);
      record_live[sa] = 1;
    endfunction

    function void record_cleared(int sa);
      record_live[sa] = 0;
    endfunction

    // A blocked index still reads its record, which makes a valid stale record BAD_CONFIG
    function int sa_add(sa_c sa, int tenant);
      if (!in_range(tenant, sa.index)) return STATUS_OWNERSHIP;
      if (sas.exists(sa.index) && sas[sa.index].installed) begin
        if (sas[sa.index].tenant != tenant) return STATUS_OWNERSHIP;
        return STATUS_BAD_CONFIG;
      end
      if (is_blocked(sa.index) && is_live(sa.index)) begin
        coverage.sample_blocked("sa_add_bad_config");
        return STATUS_BAD_CONFIG;
      end
      if (sa.dir == DIR_IN && spi_table.exists(spi_key(sa.tenant, sa.spi))) return STATUS_DUP_SPI;
      if (is_blocked(sa.index)) coverage.sample_blocked("sa_add_ok");
      blocked.delete(sa.index);
      sa.clear_state();
      sa.installed = 1;
      sas[sa.index] = sa;
      if (sa.dir == DIR_IN) spi_table[spi_key(sa.tenant, sa.spi)] = sa.index;
      else board.out_sa_by_spi[sa.spi] = sa.index;
      return STATUS_OK;
    endfunction

    function int sa_delete(int sa, int tenant);
      if (!in_range(tenant, sa)) return STATUS_OWNERSHIP;
      if (!sas.exists(sa) || !sas[sa].installed) return STATUS_NO_SA;
      if (sas[sa].tenant != tenant) return STATUS_OWNERSHIP;
      sas[sa].installed = 0;
      if (sas[sa].dir == DIR_IN) spi_table.delete(spi_key(sas[sa].tenant, sas[sa].spi));

      // Take the delete's write-back as OKAY until an error response says otherwise
      if (is_blocked(sa)) coverage.sample_blocked("sa_delete");
      live_before_delete[sa] = is_live(sa);
      record_live[sa] = 0;
      blocked.delete(sa);
      return STATUS_OK;
    endfunction

    // Replace the key and limits, keep the numbers and window, clear the lifetime state
    function int sa_update(sa_c update, int tenant);
      sa_c sa;
      if (!in_range(tenant, update.index)) return STATUS_OWNERSHIP;
      if (!sas.exists(update.index) || !sas[update.index].installed) return STATUS_NO_SA;
      if (is_blocked(update.index)) begin
        coverage.sample_blocked("sa_update");
        return STATUS_MEM_ERROR;
      end
      sa = sas[update.index];
      if (sa.tenant != tenant) return STATUS_OWNERSHIP;
      if (sa.lease_expired) coverage.sample_lease_expiry("sa_update");
      sa.life = update.life;
      sa.life_bytes = 0;
      sa.life_packets = 0;
      sa.soft_raised = 0;
      sa.expired = sa.lease_expired;
      return STATUS_OK;
    endfunction

    // Predict a command status
    // Reserves are taken at their reset values, which no test changes.
    function int command_status(const ref byte unsigned record[128]);
      int opcode;
      int tenant;
      int sa;
      bit installed;
      opcode = record[CMD_OFF_OPCODE];
      tenant = record[CMD_OFF_TENANT];
      sa = {record[CMD_OFF_SA+1], record[CMD_OFF_SA]};
      if (opcode > OP_FLUSH) return STATUS_BAD_OPCODE;
      if (opcode == OP_NOP) return STATUS_OK;
      if (tenant >= TENANTS) return STATUS_BAD_FIELD;
      if (opcode == OP_TENANT_SET) return tenant_set_status(record);
      if (opcode == OP_FLUSH) return STATUS_OK;
      if (opcode == OP_STATS_READ && record[CMD_OFF_FLAGS][CMD_FLAG_BY_TENANT]) return STATUS_OK;
      if (sa >= SA_COUNT) return STATUS_BAD_FIELD;
      if (!in_range(tenant, sa)) return STATUS_OWNERSHIP;
      if (is_blocked(sa) && opcode inside {OP_SA_UPDATE, OP_STATS_READ}) begin
        if (opcode == OP_STATS_READ) coverage.sample_blocked("stats_read");
        return STATUS_MEM_ERROR;
      end
      installed = sas.exists(sa) && sas[sa].installed;
      if (installed && sas[sa].tenant != tenant) return STATUS_OWNERSHIP;
      if (opcode == OP_SA_ADD) begin
        int window;
        longint unsigned spi;
        bit inbound;
        inbound = record[CMD_OFF_FLAGS][CMD_FLAG_DIR_IN];
        window = {record[CMD_OFF_WINDOW+1], record[CMD_OFF_WINDOW]};
        spi = {record[CMD_OFF_SPI+3], record[CMD_OFF_SPI+2], record[CMD_OFF_SPI+1],
               record[CMD_OFF_SPI]};
        if (record[CMD_OFF_SUITE_MODE][3:2] > MODE_TRANSPORT || record[CMD_OFF_SUITE_MODE][7:5] != 0 ||
            (record[CMD_OFF_SUITE_MODE][4] && record[CMD_OFF_SUITE_MODE][1:0] != 0) || spi < 256 ||
            (inbound && (window < WINDOW_MIN || window > WINDOW_MAX)))
          return STATUS_BAD_FIELD;
        if (installed || (is_blocked(sa) && is_live(sa))) return STATUS_BAD_CONFIG;
        if (inbound && spi_table.exists(spi_key(tenant, spi))) return STATUS_DUP_SPI;
        return STATUS_OK;
      end
      return installed ? STATUS_OK : STATUS_NO_SA;
    endfunction

    function int tenant_set_status(const ref byte unsigned record[128]);
      int mshr_cap;
      int base;
      int count;
      int pages;
      mshr_cap = record[TCMD_OFF_MSHR_CAP];
      base = {record[TCMD_OFF_SA_BASE+1], record[TCMD_OFF_SA_BASE]};
      count = {record[TCMD_OFF_SA_COUNT+1], record[TCMD_OFF_SA_COUNT]};
      if (record[TCMD_OFF_WEIGHT] == 0 || record[TCMD_OFF_DEFAULT] > DEFAULT_EXCEPTION ||
          mshr_cap == 0 || mshr_cap > MSHRS || base + count > SA_COUNT)
        return STATUS_BAD_FIELD;
      pages = {record[TCMD_OFF_BUF_MIN+1], record[TCMD_OFF_BUF_MIN]} + 2 * RESERVE_PAGES;
      foreach (tenants[number]) if (number != record[CMD_OFF_TENANT]) pages += tenants[number].buf_min;
      return pages > PAGES ? STATUS_BAD_CONFIG : STATUS_OK;
    endfunction

    function longint unsigned tenant_sent(int tenant, int dir);
      return sent_packets.exists(tenant) ? sent_packets[tenant][dir] : 0;
    endfunction

    // Egress and drop outcomes
    function void count(string what);
      if (!outcome_counts.exists(what)) outcome_counts[what] = 0;
      outcome_counts[what]++;
    endfunction

    function void drop(frame_c frame, int dir, int reason, sa_c sa = null);
      touch_tenant(frame.tenant);
      drops[frame.tenant][dir][reason]++;
      drop_log[frame.tenant].push_back(reason);
      drop_dirs[frame.tenant] |= 2'(1 << dir);
      coverage.sample_drop(dir, reason);
      if (sa != null && sa.tenant == frame.tenant) begin
        if (reason inside {DROP_DST_MISMATCH, DROP_HARD_LIFE, DROP_SEQ_OVERFLOW, DROP_REPLAY,
                           DROP_ICV, DROP_PADDING, DROP_FLUSHED})
          sa.drops[reason]++;
      end
      count($sformatf("drop %s", drop_name(reason)));
    endfunction

    function void send(frame_c frame, int dir, int port, string key, const ref byte_q_t data,
                       input int status = 0, input sa_c sa = null,
                       input longint unsigned seq = 0);
      expect_c entry = new();
      entry.port = port;
      entry.key = key;
      entry.number = frame.number;
      entry.tenant = frame.tenant;
      entry.sa = sa == null ? 0 : sa.index;
      entry.sa_valid = port == PORT_HOST_OUT && status == HOST_STATUS_DECRYPTED;
      entry.status = status;
      entry.seq = seq;
      entry.data = data;
      if (sa != null) begin
        int length;
        entry.protected_by = sa;
        if (dir == DIR_OUT) inner_shape(frame.data, sa.mode == MODE_TRANSPORT, entry.tags, length);
        else inner_shape(data, sa.mode == MODE_TRANSPORT, entry.tags, length);
        entry.remainder = length % 16;
      end
      board.expect_frame(entry);
      touch_tenant(frame.tenant);
      sent_packets[frame.tenant][dir]++;
      sent_bytes[frame.tenant][dir] += data.size();
      if (sa != null) begin
        sa.sent_packets++;
        sa.sent_bytes += data.size();
      end
      count(port == PORT_NET_OUT ? "net_out" : $sformatf("host_out status %0d", status));
    endfunction

    function void raise(int kind, int tenant, int sa, frame_c frame = null, int reason = 0);
      event_c item = new();
      item.kind = kind;
      item.tenant = tenant;
      item.sa = sa;
      item.reason = reason;
      item.raised_at = cycle;
      item.first_at = frame != null ? frame.first_accept : cycle;
      if (frame != null) begin
        item.proto = frame.proto;
        item.src_port = frame.proto inside {6, 17, 132} && !frame.fragment ? frame.sport : 0;
        item.dst_port = frame.proto inside {6, 17, 132} && !frame.fragment ? frame.dport : 0;
        item.src = frame.src;
        item.dst = frame.dst;
      end
      events.push_back(item);
    endfunction

    // An error response on an access of an SA
    // A lease write error expires the SA without a HARD_LIFE event. A failed write-back blocks the
    // index, and one of SA_DELETE leaves the record as it was before the delete.
    function void mem_error(int access, int sa);
      if (!sas.exists(sa)) begin
        fail($sformatf("memory error on the record of SA %0d, which the model does not know", sa));
        return;
      end
      raise(EVT_MEM_ERROR, sas[sa].tenant, sa, null, access);
      coverage.sample_mem_error(sas[sa].dir, access);
      if (access == MEM_ACCESS_LEASE) begin
        sas[sa].expired = 1;
        sas[sa].lease_expired = 1;
      end
      if (access == MEM_ACCESS_WRITE_BACK) begin
        blocked[sa] = 1;
        if (!sas[sa].installed && live_before_delete.exists(sa))
          record_live[sa] = live_before_delete[sa];
      end
      count($sformatf("memory error access %0d", access));
    endfunction

    function void apply_default(frame_c frame, int dir, int status);
      int action;
      action = tenants.exists(frame.tenant) ? tenants[frame.tenant].default_action : DEFAULT_DROP;
      if (action == DEFAULT_DROP) begin
        drop(frame, dir, DROP_DEFAULT);
      end else if (action == DEFAULT_BYPASS && dir == DIR_OUT) begin
        send(frame, dir, PORT_NET_OUT, $sformatf("t%0do", frame.tenant), frame.data);
      end else if (action == DEFAULT_BYPASS) begin
        send(frame, dir, PORT_HOST_OUT, $sformatf("x%0di", frame.tenant), frame.data,
             HOST_STATUS_BYPASS);
      end else begin
        send(frame, dir, PORT_HOST_OUT, $sformatf("x%0d%s", frame.tenant, dir == DIR_OUT ? "o" : "i"),
             frame.data, status);
      end
    endfunction

    function int ingress_reason(frame_c frame);
      if (frame.error_sof || frame.error_last) return INGRESS_MAC_ERROR;
      if (frame.malformed || frame.truncate_beats > 0 || frame.data.size() > MAX_FRAME_BYTES)
        return INGRESS_MALFORMED;
      if (frame.window) return INGRESS_WINDOW;
      if (frame.ipv4_bad) return INGRESS_IPV4_CSUM;
      if (frame.udp_bad && frame.port == PORT_NET_IN) return INGRESS_UDP_CSUM;
      if (!tenants.exists(frame.tenant)) return INGRESS_BUF_FULL;
      return INGRESS_OK;
    endfunction

    // Charge a lifetime count and raise its events
    function bit charge(sa_c sa, int length, bit inbound);
      bit hard;
      sa.life_bytes += length;
      sa.life_packets++;
      if (!sa.soft_raised && ((sa.life[0] != 0 && sa.life_bytes >= sa.life[0]) ||
                              (sa.life[2] != 0 && sa.life_packets >= sa.life[2]))) begin
        sa.soft_raised = 1;
        raise(EVT_SOFT_LIFE, sa.tenant, sa.index);
      end
      hard = (sa.life[1] != 0 && sa.life_bytes >= sa.life[1]) ||
          (sa.life[3] != 0 && sa.life_packets >= sa.life[3]);
      if (inbound && hard && !sa.expired) begin
        sa.expired = 1;
        raise(EVT_HARD_LIFE, sa.tenant, sa.index);
      end
      return hard;
    endfunction

    function void outbound(frame_c frame);
      sa_c sa;
      longint unsigned limit;
      if (frame.policy >= POLICY_DISCARD) begin
        drop(frame, DIR_OUT, DROP_POLICY);
        return;
      end
      if (frame.policy == POLICY_BYPASS) begin
        send(frame, DIR_OUT, PORT_NET_OUT, $sformatf("t%0do", frame.tenant), frame.data);
        return;
      end
      if (!frame.sa_valid) begin
        raise(EVT_NULL_SA, frame.tenant, 0, frame);
        apply_default(frame, DIR_OUT, HOST_STATUS_EXC_NULL_SA);
        return;
      end
      if (frame.l3 == L3_NONE) begin
        apply_default(frame, DIR_OUT, HOST_STATUS_EXC_OUTBOUND);
        return;
      end
      if (!in_range(frame.tenant, frame.sa)) begin
        drop(frame, DIR_OUT, DROP_OWNERSHIP);
        return;
      end

      // Lookup and dispatch checks
      if (frame.mem_drop != 0) begin
        drop(frame, DIR_OUT, frame.mem_drop, sas.exists(frame.sa) ? sas[frame.sa] : null);
        return;
      end
      if (is_blocked(frame.sa)) begin
        coverage.sample_blocked("packet_out");
        drop(frame, DIR_OUT, DROP_SA_INVALID);
        return;
      end
      if (!sas.exists(frame.sa) || !sas[frame.sa].installed) begin
        drop(frame, DIR_OUT, DROP_SA_INVALID);
        return;
      end
      sa = sas[frame.sa];
      if (sa.tenant != frame.tenant) begin
        drop(frame, DIR_OUT, DROP_OWNERSHIP);
        return;
      end
      if (frame.fragment && sa.mode == MODE_TRANSPORT) begin
        apply_default(frame, DIR_OUT, HOST_STATUS_EXC_OUTBOUND);
        return;
      end
      if (sa.dir != DIR_OUT) begin
        drop(frame, DIR_OUT, DROP_SA_INVALID);
        return;
      end
      if (sa.expired) begin
        drop(frame, DIR_OUT, DROP_HARD_LIFE, sa);
        return;
      end
      limit = sa.esn ? 64'hffff_ffff_ffff_ffff : 64'hffff_ffff;
      if (sa.next_seq > limit || sa.next_seq == 0) begin
        drop(frame, DIR_OUT, DROP_SEQ_OVERFLOW, sa);
        sa.expired = 1;
        raise(EVT_SEQ_OVERFLOW, sa.tenant, sa.index);
        return;
      end
      if ((sa.life[1] != 0 && sa.life_bytes + frame.data.size() > sa.life[1]) ||
          (sa.life[3] != 0 && sa.life_packets + 1 > sa.life[3])) begin
        drop(frame, DIR_OUT, DROP_HARD_LIFE, sa);
        sa.expired = 1;
        raise(EVT_HARD_LIFE, sa.tenant, sa.index);
        return;
      end
      if (frame.gen_seq != sa.next_seq)
        fail($sformatf("frame %0d: generator sealed sequence %0d, model assigns %0d",
                       frame.number, frame.gen_seq, sa.next_seq));
      void'(charge(sa, frame.data.size(), 0));

      // Pick the key by where the frame fell against a running SA_UPDATE
      if (frame.expected_alt.size() > 0 && update_state.exists(sa.index) &&
          update_state[sa.index] == 2) begin
        send(frame, DIR_OUT, PORT_NET_OUT, $sformatf("sa%0d", sa.index), frame.expected_alt, 0, sa,
             sa.next_seq);
      end else begin
        send(frame, DIR_OUT, PORT_NET_OUT, $sformatf("sa%0d", sa.index), frame.expected, 0, sa,
             sa.next_seq);
        if (frame.expected_alt.size() > 0 && update_state.exists(sa.index) &&
            update_state[sa.index] == 1)
          board.queues[$sformatf("sa%0d", sa.index)][$].alt = frame.expected_alt;
      end
      sa.next_seq++;
    endfunction

    function bit is_replay(sa_c sa, longint unsigned seq);
      if (seq == 0) return 1;
      if (seq + sa.window <= sa.top) return 1;
      if (seq <= sa.top && sa.bitmap.exists(seq)) return 1;
      return 0;
    endfunction

    // Infer the high half of an ESN sequence number
    function bit full_seq(sa_c sa, longint unsigned low, output longint unsigned seq);
      longint unsigned top_high;
      longint unsigned top_low;
      longint unsigned high;
      longint unsigned bottom;
      bit in_window;
      if (!sa.esn) begin
        seq = low;
        return 1;
      end
      top_high = sa.top >> 32;
      top_low = sa.top & 'hffff_ffff;
      bottom = (top_low - sa.window + 1) & 'hffff_ffff;
      if (top_low >= sa.window - 1) begin
        in_window = low >= bottom;
        high = in_window ? top_high : top_high + 1;
      end else begin
        in_window = low >= bottom;
        if (in_window) begin
          if (top_high == 0) return 0;
          high = top_high - 1;
        end else begin
          high = top_high;
        end
      end
      seq = (high << 32) | low;
      return 1;
    endfunction

    function void inbound(frame_c frame);
      sa_c sa;
      longint unsigned seq;
      byte_q_t stripped;
      if (frame.l3 == L3_NONE || (!frame.esp && !frame.ike) || frame.fragment) begin
        apply_default(frame, DIR_IN, HOST_STATUS_EXC_NON_ESP);
        return;
      end
      if (frame.ike) begin
        apply_default(frame, DIR_IN, HOST_STATUS_EXC_IKE);
        return;
      end
      if (!spi_table.exists(spi_key(frame.tenant, frame.spi))) begin
        drop(frame, DIR_IN, DROP_UNKNOWN_SPI);
        return;
      end
      sa = sas[spi_table[spi_key(frame.tenant, frame.spi)]];
      if (frame.mem_drop != 0) begin
        drop(frame, DIR_IN, frame.mem_drop, sa);
        return;
      end
      if (is_blocked(sa.index)) begin
        coverage.sample_blocked("packet_in");
        drop(frame, DIR_IN, DROP_SA_INVALID);
        return;
      end

      // Dispatch checks
      if (sa.tunnel_dst != frame.dst) begin
        drop(frame, DIR_IN, DROP_DST_MISMATCH, sa);
        return;
      end
      if (sa.expired) begin
        drop(frame, DIR_IN, DROP_HARD_LIFE, sa);
        return;
      end
      if (!full_seq(sa, frame.seq, seq) || is_replay(sa, seq)) begin
        drop(frame, DIR_IN, DROP_REPLAY, sa);
        return;
      end

      // Lane and commit checks
      if (frame.icv_bad || (sa.esn && seq != frame.gen_seq)) begin
        drop(frame, DIR_IN, DROP_ICV, sa);
        return;
      end
      if (frame.pad_bad) begin
        drop(frame, DIR_IN, DROP_PADDING, sa);
        return;
      end
      // The bitmap is kept by full sequence number, so moving the top clears nothing
      if (seq > sa.top) sa.top = seq;
      sa.bitmap[seq] = 1;
      if (frame.expected.size() == 0)
        fail($sformatf("frame %0d: model delivers a frame the generator left without a result",
                       frame.number));
      void'(charge(sa, frame.data.size(), 1));
      send(frame, DIR_IN, PORT_HOST_OUT, $sformatf("sa%0d", sa.index), frame.expected,
           HOST_STATUS_DECRYPTED, sa, seq);
    endfunction

    // A frame finished at an ingress port
    function void accept(frame_c frame);
      int dir;
      int reason;
      dir = frame.port == PORT_HOST_IN ? DIR_OUT : DIR_IN;
      reason = ingress_reason(frame);
      ingress[dir][reason]++;
      coverage.sample_ingress(dir, reason);
      if (reason != INGRESS_OK) begin
        count($sformatf("ingress %s", ingress_name(reason)));
        return;
      end
      accepted[dir]++;
      if (frame.flushed) flushed(frame, dir);
      else if (dir == DIR_OUT) outbound(frame);
      else inbound(frame);
    endfunction

    // A frame queued behind its tenant's token bucket when FLUSH runs
    function void flushed(frame_c frame, int dir);
      sa_c sa;
      if (dir == DIR_OUT && sas.exists(frame.sa)) sa = sas[frame.sa];
      if (dir == DIR_IN && spi_table.exists(spi_key(frame.tenant, frame.spi)))
        sa = sas[spi_table[spi_key(frame.tenant, frame.spi)]];
      if (sa == null || !sa.installed)
        fail($sformatf("frame %0d: flushed frame without an installed SA", frame.number));
      drop(frame, dir, DROP_FLUSHED, sa);
    endfunction

    function longint unsigned tenant_counter(int tenant, int dir, int index);
      if (!sent_packets.exists(tenant)) return 0;
      if (index == 0) return sent_packets[tenant][dir];
      if (index == 1) return sent_bytes[tenant][dir];
      return drops[tenant][dir][index-1];
    endfunction

    function longint unsigned sa_counter(sa_c sa, int index);
      if (index == 0) return sa.sent_packets;
      if (index == 1) return sa.sent_bytes;
      return sa.drops[index-1];
    endfunction

    function longint unsigned tenant_drops(int tenant, bit with_unknown_spi);
      longint unsigned total = 0;
      if (!drops.exists(tenant)) return 0;
      for (int dir = 0; dir < 2; dir++)
        for (int reason = 1; reason < DROP_REASONS; reason++)
          if (with_unknown_spi || reason != DROP_UNKNOWN_SPI) total += drops[tenant][dir][reason];
      return total;
    endfunction

    function void summary();
      foreach (outcome_counts[what]) $display("model: %s %0d", what, outcome_counts[what]);
    endfunction
  endclass

  // Ingress stream driver: host DMA bursts or MAC line-rate pacing
  class ingress_driver_c;
    virtual tb_top_stream_if bus;
    ref_model_c model;
    int port;
    frame_c queue[$];
    int gap_percent;
    real bytes_per_cycle;
    real next_start;
    bit busy;
    bit abort;
    int frames_done;
    longint bytes_done;
    bit unmodelled;
    int accepted_by_tenant[int];
    longint first_cycle;
    longint last_cycle;

    function new(virtual tb_top_stream_if bus, ref_model_c model, int port);
      this.bus = bus;
      this.model = model;
      this.port = port;
      bytes_per_cycle = 0;
      next_start = 0;
      first_cycle = -1;
    endfunction

    function logic [31:0] user(frame_c frame, bit sof, bit last);
      logic error;
      error = (sof && frame.error_sof) || (last && frame.error_last);
      if (port == PORT_HOST_IN)
        return 32'({sof, 6'(frame.tenant), 14'(frame.sa), 1'(frame.sa_valid), 2'(frame.policy), error});
      return 32'({sof, 6'(frame.tenant), error});
    endfunction

    function void idle();
      bus.tvalid <= 0;
      bus.tlast <= 0;
      bus.tdata <= '0;
      bus.tkeep <= '0;
      bus.tuser <= '0;
    endfunction

    task run();
      idle();
      forever begin
        frame_c frame;
        wait (queue.size() > 0);
        frame = queue[0];
        busy = 1;
        send(frame);
        void'(queue.pop_front());
        busy = 0;
      end
    endtask

    task send(frame_c frame);
      int beats;
      int beat;
      beats = (frame.data.size() + 63) / 64;
      if (frame.truncate_beats > 0) beats = frame.truncate_beats;

      // Pace frame starts to the offered line rate
      // Keep the fractional schedule while a start is late only by rounding to a cycle, so the
      // offered rate is exact. Restart it after a real stall so the lost time is not made up in a burst.
      if (bytes_per_cycle > 0) begin
        while (real'(cycle) < next_start && !abort) @(posedge bus.clk);
        next_start = (real'(cycle) - next_start < 1.0 ? next_start : real'(cycle)) +
            (frame.data.size() + 24) / bytes_per_cycle;
      end
      beat = 0;
      while (beat < beats) begin
        logic [511:0] data;
        logic [63:0] keep;
        bit last;
        if (abort) return;
        if (gap_percent > 0 && beat > 0 && $urandom_range(99) < gap_percent) begin
          bus.tvalid <= 0;
          @(posedge bus.clk);
          continue;
        end
        pack_beat(frame.data, beat, data, keep);
        last = beat == beats - 1 && frame.truncate_beats == 0;
        bus.tdata <= data;
        bus.tkeep <= keep;
        bus.tlast <= last;
        bus.tuser <= user(frame, beat == 0, last);
        bus.tvalid <= 1;
        if (beat == 0) frame.first_offer = cycle + 1;
        do @(posedge bus.clk); while (!(bus.tready && bus.tvalid) && !abort);
        if (abort) return;
        if (beat == 0) frame.first_accept = cycle;
        if (first_cycle < 0) first_cycle = cycle;
        beat++;
      end
      frame.last_accept = cycle;
      last_cycle = cycle;
      bus.tvalid <= 0;
      bus.tlast <= 0;
      frames_done++;
      bytes_done += frame.data.size();
      frame.accepted = 1;
      if (!accepted_by_tenant.exists(frame.tenant)) accepted_by_tenant[frame.tenant] = 0;
      accepted_by_tenant[frame.tenant]++;
      if (unmodelled) return;
      if (model.loose_tenant.exists(frame.tenant))
        model.loose_count[port == PORT_HOST_IN ? DIR_OUT : DIR_IN]++;
      else model.accept(frame);
    endtask
  endclass

  // Weighted fairness meter on network egress
  class fairness_meter_c;
    localparam int WINDOW_CYCLES = 65536;
    localparam int FRAME_SLACK = 9216;

    int weights[int];
    int tenant_of_spi[longint unsigned];
    int length_of_spi[longint unsigned];
    longint unsigned last_seq[longint unsigned];
    longint window_start;
    int windows;
    longint bytes[][int];
    int frames_seen[int];
    int fewest_inside[][int];
    longint largest;
    string name = "outbound";
    int tenant_of_sa[int];
    int length_of_sa[int];
    int esp_length_of_sa[int];

    function new(int windows);
      this.windows = windows;
      bytes = new[windows];
      fewest_inside = new[windows];
      window_start = -1;
    endfunction

    // Track the fewest frames of each tenant inside the engine
    function void sample(longint at, int accepted[int]);
      longint window;
      if (window_start < 0 || at < window_start) return;
      window = (at - window_start) / WINDOW_CYCLES;
      if (window >= windows) return;
      foreach (weights[tenant]) begin
        int queued;
        queued = (accepted.exists(tenant) ? accepted[tenant] : 0) -
            (frames_seen.exists(tenant) ? frames_seen[tenant] : 0);
        if (!fewest_inside[window].exists(tenant) || queued < fewest_inside[window][tenant])
          fewest_inside[window][tenant] = queued;
      end
    endfunction

    // Charge the bytes of one beat to the window of its cycle
    function void beat(longint at, int tenant, int count);
      longint window;
      if (window_start < 0 || at < window_start) return;
      window = (at - window_start) / WINDOW_CYCLES;
      if (window >= windows) return;
      if (!bytes[window].exists(tenant)) bytes[window][tenant] = 0;
      bytes[window][tenant] += count;
    endfunction

    // Check the SA, length and sequence number of a whole frame
    function void frame(const ref byte_q_t data, input int tenant);
      longint unsigned spi;
      longint unsigned seq;
      if (!esp_fields(data, spi, seq) || !tenant_of_spi.exists(spi)) begin
        fail($sformatf("net_out: %0d-byte frame of tenant %0d is not ESP of a known SA", data.size(),
                       tenant));
        return;
      end
      if (tenant_of_spi[spi] != tenant)
        fail($sformatf("net_out SPI %08x: tenant %0d, expected %0d", spi, tenant, tenant_of_spi[spi]));
      if (data.size() != length_of_spi[spi])
        fail($sformatf("net_out SPI %08x: %0d bytes, expected %0d", spi, data.size(),
                       length_of_spi[spi]));
      if (seq != last_seq[spi] + 1)
        fail($sformatf("net_out SPI %08x: sequence %0d follows %0d", spi, seq, last_seq[spi]));
      last_seq[spi] = seq;
      if (!frames_seen.exists(tenant)) frames_seen[tenant] = 0;
      frames_seen[tenant]++;
    endfunction

    // Check a decrypted frame by SA, then charge the bytes decryption removed, because inbound
    // DRR charges the ESP frame length
    function void frame_in(const ref byte_q_t data, input int tenant, input int sa, input int sa_valid,
                           input int status, input longint at);
      if (status != HOST_STATUS_DECRYPTED || !sa_valid || !tenant_of_sa.exists(sa)) begin
        fail($sformatf("host_out: %0d-byte frame of tenant %0d, status %0d, SA %0d, is not of a known SA",
                       data.size(), tenant, status, sa));
        return;
      end
      if (tenant_of_sa[sa] != tenant)
        fail($sformatf("host_out SA %0d: tenant %0d, expected %0d", sa, tenant, tenant_of_sa[sa]));
      if (data.size() != length_of_sa[sa])
        fail($sformatf("host_out SA %0d: %0d bytes, expected %0d", sa, data.size(), length_of_sa[sa]));
      beat(at, tenant, esp_length_of_sa[sa] - data.size());
      if (!frames_seen.exists(tenant)) frames_seen[tenant] = 0;
      frames_seen[tenant]++;
    endfunction

    // Compare every tenant with its weighted share of each window
    function void report(int quantum);
      int weight_sum;
      weight_sum = 0;
      foreach (weights[tenant]) weight_sum += weights[tenant];
      largest = 0;
      for (int window = 0; window < windows; window++) begin
        longint total;
        total = 0;
        foreach (weights[tenant]) total += bytes[window].exists(tenant) ? bytes[window][tenant] : 0;
        $display("fairness %s window %0d: %0d bytes left in %0d cycles (%0.2f Gb/s)", name, window,
                 total, WINDOW_CYCLES, real'(total) * 8.0 * 0.425 / WINDOW_CYCLES);
        foreach (weights[tenant]) begin
          longint left;
          real share;
          real deviation;
          longint bound;
          left = bytes[window].exists(tenant) ? bytes[window][tenant] : 0;
          share = real'(total) * weights[tenant] / weight_sum;
          deviation = real'(left) - share;
          bound = longint'(weights[tenant]) * quantum + FRAME_SLACK;
          $display("  tenant %0d weight %0d: %0d bytes, share %0.1f, deviation %0.1f, bound %0d, fewest frames inside %0d",
                   tenant, weights[tenant], left, share, deviation, bound,
                   fewest_inside[window].exists(tenant) ? fewest_inside[window][tenant] : 0);
          if (fewest_inside[window].exists(tenant) && fewest_inside[window][tenant] < 2)
            $display("  tenant %0d had at most one frame inside the engine in window %0d, so its queue was not backlogged",
                     tenant, window);
          if ((deviation < 0 ? -deviation : deviation) > largest)
            largest = longint'(deviation < 0 ? -deviation : deviation);
          if (deviation > bound || deviation < -bound)
            fail($sformatf("%s window %0d tenant %0d: %0d bytes differ from the share of %0.1f by more than %0d",
                           name, window, tenant, left, share, bound));
        end
      end
      $display("fairness %s: largest deviation %0d bytes over %0d windows", name, largest, windows);
    endfunction
  endclass

  // Egress stream receiver with random backpressure
  class egress_monitor_c;
    virtual tb_top_stream_if bus;
    scoreboard_c board;
    int port;
    int stall_percent;
    real bytes_per_cycle;
    real credit;
    byte_q_t data;
    logic [31:0] frame_user;
    bit open;
    longint first_cycle;
    int frames;
    longint bytes;
    longint start_cycle;
    longint end_cycle;
    longint first_beat_cycles[$];
    int wire_bytes[int];
    longint measured_bytes;
    int measured_frames;
    longint measure_first;
    longint measure_last;
    fairness_meter_c meter;

    function new(virtual tb_top_stream_if bus, scoreboard_c board, int port);
      this.bus = bus;
      this.board = board;
      this.port = port;
      start_cycle = -1;
      measure_first = -1;
    endfunction

    // Clear the measurement before its frames are named in wire_bytes
    function void start_measure();
      wire_bytes.delete();
      measured_bytes = 0;
      measured_frames = 0;
      measure_first = -1;
      measure_last = -1;
    endfunction

    function string name();
      return port == PORT_NET_OUT ? "net_out" : "host_out";
    endfunction

    task run();
      bus.tready <= 0;
      forever begin
        @(posedge bus.clk);
        if (!bus.rst_n) begin
          open = 0;
          data.delete();
          bus.tready <= 1;
          continue;
        end
        if (bus.tvalid && bus.tready) beat();

        // Pace to a MAC draining at the line rate, counting the wire overhead at tlast
        if (bytes_per_cycle > 0) begin
          if (bus.tvalid && bus.tready) credit -= $countones(bus.tkeep) + (bus.tlast ? 24 : 0);
          credit = credit + bytes_per_cycle > 128.0 ? 128.0 : credit + bytes_per_cycle;
          bus.tready <= credit >= 0.0;
          continue;
        end
        bus.tready <= stall_percent == 0 || $urandom_range(99) >= stall_percent;
      end
    endtask

    function void beat();
      bit sof;
      sof = port == PORT_NET_OUT ? bus.tuser[6] : bus.tuser[25];
      if (sof && open) fail($sformatf("%s: sof inside an open frame", name()));
      if (!sof && !open) begin
        fail($sformatf("%s: beat without sof outside a frame", name()));
        return;
      end
      if (sof) begin
        open = 1;
        data.delete();
        frame_user = bus.tuser;
        first_cycle = cycle;
        first_beat_cycles.push_back(cycle);
      end else if ((bus.tuser & ~(32'h1 << (port == PORT_NET_OUT ? 6 : 25))) !=
                   (frame_user & ~(32'h1 << (port == PORT_NET_OUT ? 6 : 25)))) begin
        fail($sformatf("%s: tuser changes inside a frame", name()));
      end
      if (meter != null)
        meter.beat(cycle, port == PORT_NET_OUT ? frame_user[5:0] : frame_user[24:19],
                   $countones(bus.tkeep));
      for (int i = 0; i < 64; i++) begin
        if (bus.tkeep[i]) begin
          if (i > 0 && !bus.tkeep[i-1]) fail($sformatf("%s: tkeep not contiguous", name()));
          data.push_back(bus.tdata[8*i+:8]);
        end else if (!bus.tlast) begin
          fail($sformatf("%s: tkeep clear on a beat before tlast", name()));
        end
      end
      if (bus.tlast) begin
        open = 0;
        frames++;
        bytes += data.size();
        if (start_cycle < 0) start_cycle = first_cycle;
        end_cycle = cycle;
        if (meter != null && port == PORT_NET_OUT)
          meter.frame(data, frame_user[5:0]);
        else if (meter != null)
          meter.frame_in(data, frame_user[24:19], frame_user[18:5], frame_user[4], frame_user[3:0],
                         cycle);
        else if (port == PORT_NET_OUT)
          board.observe(port, data, frame_user[5:0], 0, 0, 0, first_cycle);
        else
          board.observe(port, data, frame_user[24:19], frame_user[18:5], frame_user[4],
                        frame_user[3:0], first_cycle);
        if (port == PORT_HOST_OUT) coverage.sample_host_status(frame_user[3:0]);

        // The window opens at the first measured tlast, so that frame's bytes are not counted
        if (wire_bytes.exists(board.last_matched)) begin
          if (measure_first < 0) measure_first = cycle;
          else measured_bytes += wire_bytes[board.last_matched];
          measure_last = cycle;
          measured_frames++;
        end
      end
    endfunction
  endclass

  // Strobe patterns an error rule matches
  localparam int STROBES_ANY = 0;
  localparam int STROBES_FULL = 1;
  localparam int STROBES_PARTIAL = 2;

  // SA context record header, from the record layout
  localparam int RECORD_VALID = 0;
  localparam int RECORD_TENANT = 1;
  localparam int RECORD_FLAGS = 2;
  localparam int RECORD_EPOCH = 4;
  localparam int RECORD_FLAG_INBOUND = 0;
  localparam int RECORD_FLAG_DELETED = 3;
  localparam int RECORD_LIFE_PACKETS = 488;

  // Event type written over each record the driver has taken
  localparam int EVT_TYPE_CONSUMED = 8'hee;

  // Host memory bursts and error responses
  // Declare these outside host_memory_c. Verilator writes a struct declared in a class into the class's C++
  // header, and the header of tb_top then includes it before the AXI interface type is declared.
  typedef struct {
    int id;
    longint unsigned addr;
    int len;
    longint ready_at;
    longint accepted_at;
    longint event_slot;
    int resp;
    int error_beat;
    bit partial;
    int lease_sa;
    longint unsigned lease;
    bit stray;
  } mem_burst_t;

  // An error response on chosen accesses
  typedef struct {
    bit write;
    longint unsigned low;
    longint unsigned high;
    int strobes;
    int resp;
    int count;
    int delay;
    int beat;
    longint unsigned spare;
  } mem_error_rule_t;

  typedef struct {
    bit write;
    longint unsigned addr;
    int len;
    int resp;
    bit partial;
    longint unsigned lease;
    longint at;
    bit stray;
  } mem_error_seen_t;

  // Host memory: AXI4 slave with long read latency, out of order by ID
  class host_memory_c;
    typedef mem_burst_t burst_t;
    typedef mem_error_rule_t error_rule_t;
    typedef mem_error_seen_t error_seen_t;

    virtual tb_top_axi_if bus;
    byte unsigned mem[longint unsigned];
    burst_t reads[int][$];
    burst_t writes[$];
    burst_t responses[int][$];
    logic [511:0] wdata_q[$];
    logic [63:0] wstrb_q[$];
    bit wlast_q[$];
    int latency_min;
    int latency_max;
    int write_latency_min;
    int write_latency_max;
    bit reading;
    bit responding;
    burst_t current;
    burst_t response;
    int beat;
    longint unsigned msi_addr;
    int msi_count;
    longint msi_last_cycle;
    longint last_event_write_cycle;
    longint unsigned evt_base;
    longint unsigned evt_bytes;

    // Event ring slots, numbered from reset
    // A slot is covered once it and every slot before it hold a record answered OKAY, and
    // EVT_PROD may never pass the first slot that is not covered.
    longint evt_covered_upto;
    longint evt_consumed;
    longint evt_answered_at[longint];
    longint evt_issued_at[longint];
    bit evt_in_flight[longint];
    int evt_writes[longint];
    int evt_failures[longint];
    longint evt_failed_at[longint];
    longint evt_failed_issued[longint];
    longint evt_rewrite_at[longint];
    longint evt_accepts[$];
    event_c evt_lost[$];

    // Ring occupancy as issued, and the spans in which it was full
    // A slot counts against the room from its first write until the driver consumes it.
    longint evt_issued_upto;
    longint evt_full_since = -1;
    longint evt_full_from[$];
    longint evt_full_to[$];
    longint evt_null_issued[$];
    longint covered_at[$];
    longint covered_written[$];
    int reads_seen;
    int writes_seen;
    bit requests_since_reset;
    longint unsigned ctx_base;
    int context_fills;
    longint unsigned msi_data;
    longint msi_issued[$];
    error_rule_t error_rules[$];
    error_seen_t errors[$];
    int record_reads[int];
    int fill_reads[int];
    int record_writes[int];
    bit trace;
    bit unaligned_seen;
    int strobe_errors;

    // Lease targets
    // A lease write is allowed to a record whose last fill read found a usable outbound record,
    // and once, with the value 1 + SEQ_LEASE, after an outbound SA_ADD of the index.
    int ctx_epoch;
    longint unsigned seq_lease = 65536;
    bit lease_usable[int];
    longint unsigned lease_added[int];
    int record_owner[int];
    int lease_writes[int];
    longint unsigned lease_values[int][$];
    int stray_leases;

    function new(virtual tb_top_axi_if bus);
      this.bus = bus;
      latency_min = 200;
      latency_max = 2000;
      write_latency_min = 2;
      write_latency_max = 30;
    endfunction

    function longint unsigned read64(longint unsigned addr);
      longint unsigned value = 0;
      for (int i = 7; i >= 0; i--) value = (value << 8) | (mem.exists(addr + i) ? mem[addr+i] : 0);
      return value;
    endfunction

    function byte unsigned read8(longint unsigned addr);
      return mem.exists(addr) ? mem[addr] : 0;
    endfunction

    function void write8(longint unsigned addr, byte unsigned value);
      mem[addr] = value;
    endfunction

    // Outstanding transactions die with the interconnect
    function void reset();
      reads.delete();
      writes.delete();
      responses.delete();
      wdata_q.delete();
      wstrb_q.delete();
      wlast_q.delete();
      reading = 0;
      responding = 0;
      requests_since_reset = 0;
      evt_covered_upto = 0;
      evt_consumed = 0;
      evt_answered_at.delete();
      evt_issued_at.delete();
      evt_in_flight.delete();
      evt_writes.delete();
      evt_failures.delete();
      evt_failed_at.delete();
      evt_failed_issued.delete();
      evt_rewrite_at.delete();
      lease_open.delete();
      lease_usable.delete();
      lease_added.delete();
      if (evt_full_since >= 0) begin
        evt_full_from.push_back(evt_full_since);
        evt_full_to.push_back(cycle);
      end
      evt_full_since = -1;
      evt_issued_upto = 0;
    endfunction

    function void check_burst(string kind, longint unsigned addr, int len, int size, int burst);
      if (size != 6) fail($sformatf("AXI %s size %0d, expected 6", kind, size));
      if (addr % 64 != 0 && !unaligned_seen) begin
        unaligned_seen = 1;
        fail($sformatf("AXI %s at %h is not aligned to its 64-byte beat (reported once)", kind, addr));
      end
      if (burst != 1) fail($sformatf("AXI %s burst type %0d, expected INCR", kind, burst));
      if ((addr & 'hfff) + (len + 1) * 64 > 4096)
        fail($sformatf("AXI %s at %h, %0d beats, crosses 4 KiB", kind, addr, len + 1));
    endfunction

    // Answer the next count bursts that touch [low, high) with resp, all of them when count < 0
    // A read rule can answer a single beat of the burst with the error and the others OKAY.
    function void fail_reads(longint unsigned low, longint unsigned high, int count, int resp = 2,
                             int delay = 0, int beat = -1);
      error_rule_t rule;
      rule = '{write: 0, low: low, high: high, strobes: STROBES_ANY, resp: resp, count: count,
               delay: delay, beat: beat, spare: 0};
      error_rules.push_back(rule);
    endfunction

    // A nonzero spare lets a lease write of that value through with OKAY
    function void fail_writes(longint unsigned low, longint unsigned high, int strobes, int count,
                              int resp = 2, int delay = 0, longint unsigned spare = 0);
      error_rule_t rule;
      rule = '{write: 1, low: low, high: high, strobes: strobes, resp: resp, count: count,
               delay: delay, beat: -1, spare: spare};
      error_rules.push_back(rule);
    endfunction

    function void clear_errors();
      error_rules.delete();
    endfunction

    // Pick the response of a burst and use up its rule
    function int response_for(bit write, longint unsigned addr, int len, bit partial,
                              output int delay, output int beat, input int lease_sa = -1,
                              input longint unsigned lease = 0);
      delay = 0;
      beat = -1;
      foreach (error_rules[i]) begin
        if (error_rules[i].write != write || error_rules[i].count == 0) continue;
        if (addr + 64 * (len + 1) <= error_rules[i].low || addr >= error_rules[i].high) continue;
        if (write && error_rules[i].strobes == STROBES_FULL && partial) continue;
        if (write && error_rules[i].strobes == STROBES_PARTIAL && !partial) continue;
        if (lease_sa >= 0 && error_rules[i].spare != 0 && lease == error_rules[i].spare) continue;
        if (error_rules[i].count > 0) error_rules[i].count--;
        delay = error_rules[i].delay;
        beat = error_rules[i].beat;
        return error_rules[i].resp;
      end
      return 0;
    endfunction

    function void log_error(burst_t request, bit write);
      error_seen_t seen;
      seen = '{write: write, addr: request.addr, len: request.len, resp: request.resp,
               partial: request.partial, lease: request.lease_sa >= 0 ? request.lease : 0, at: cycle,
               stray: request.stray};
      errors.push_back(seen);
      $display("[%0d] host memory answers %s %s at %h (%0d beats)", cycle,
               request.resp == 3 ? "DECERR" : "SLVERR", write ? "write" : "read", request.addr,
               request.len + 1);
    endfunction

    // Byte lanes follow the address aligned to the beat, as in AXI4
    function longint unsigned beat_base(longint unsigned addr);
      return addr & ~64'h3f;
    endfunction

    // SA index of a context table address, or -1
    function int record_of(longint unsigned addr);
      if (ctx_base == 0 || addr < ctx_base || addr >= ctx_base + SA_COUNT * CTX_RECORD_BYTES)
        return -1;
      return (addr - ctx_base) / CTX_RECORD_BYTES;
    endfunction

    task run();
      bus.arready <= 0;
      bus.awready <= 0;
      bus.wready <= 0;
      bus.rvalid <= 0;
      bus.bvalid <= 0;
      forever begin
        @(posedge bus.clk);
        if (!bus.rst_n) begin
          reset();
          bus.arready <= 1;
          bus.awready <= 1;
          bus.wready <= 1;
          bus.rvalid <= 0;
          bus.bvalid <= 0;
          continue;
        end
        step();
      end
    endtask

    function void step();
      int ids[$];
      int delay;

      // Accept read and write requests
      if (bus.arvalid && bus.arready) begin
        burst_t request;
        check_burst("read", bus.araddr, bus.arlen, bus.arsize, bus.arburst);
        request.id = bus.arid;
        request.addr = bus.araddr;
        request.len = bus.arlen;
        request.ready_at = cycle + $urandom_range(latency_max, latency_min);
        request.resp = response_for(0, request.addr, request.len, 0, delay, request.error_beat);
        if (delay > 0) request.ready_at = cycle + delay;
        reads[request.id].push_back(request);
        reads_seen++;
        if (!request.id[5] && request.addr >= ctx_base) context_fills++;
        if (record_of(request.addr) >= 0) begin
          int index = record_of(request.addr);
          record_reads[index] = record_reads.exists(index) ? record_reads[index] + 1 : 1;
          if (!request.id[5]) fill_reads[index] = fill_reads.exists(index) ? fill_reads[index] + 1 : 1;
          if (trace)
            $display("[%0d] record read SA %0d offset %0d, %0d beats", cycle, index,
                     request.addr % CTX_RECORD_BYTES, request.len + 1);
        end
        requests_since_reset = 1;
      end
      if (bus.awvalid && bus.awready) begin
        burst_t request;
        check_burst("write", bus.awaddr, bus.awlen, bus.awsize, bus.awburst);
        request.id = bus.awid;
        request.addr = bus.awaddr;
        request.len = bus.awlen;
        request.accepted_at = cycle;
        writes.push_back(request);
        writes_seen++;
        requests_since_reset = 1;
      end
      if (bus.wvalid && bus.wready) begin
        wdata_q.push_back(bus.wdata);
        wstrb_q.push_back(bus.wstrb);
        wlast_q.push_back(bus.wlast);
      end
      complete_writes();

      // Read data, one whole burst at a time, any ready ID first
      if (bus.rvalid && bus.rready) begin
        beat++;
        if (beat > current.len) begin
          reading = 0;
          if (current.resp != 0) log_error(current, 0);
          note_fill(current);
          void'(reads[current.id].pop_front());
        end
      end
      if (!reading) begin
        foreach (reads[id]) if (reads[id].size() > 0 && reads[id][0].ready_at <= cycle) ids.push_back(id);
        if (ids.size() > 0) begin
          current = reads[ids[$urandom_range(ids.size()-1)]][0];
          reading = 1;
          beat = 0;
        end
      end
      if (reading) begin
        logic [511:0] data;
        for (int i = 0; i < 64; i++) data[8*i+:8] = read8(beat_base(current.addr) + beat * 64 + i);
        bus.rvalid <= 1;
        bus.rid <= current.id;
        bus.rdata <= data;
        bus.rresp <= current.error_beat < 0 || current.error_beat == beat ? current.resp : 0;
        bus.rlast <= beat == current.len;
      end else begin
        bus.rvalid <= 0;
        bus.rlast <= 0;
      end

      // Write responses, any ready ID first, held until taken
      if (bus.bvalid && bus.bready) begin
        void'(responses[response.id].pop_front());
        responding = 0;
        if (response.event_slot >= 0) event_answered(response);
        if (response.lease_sa >= 0) lease_open[response.lease_sa]--;
        if (response.resp != 0) log_error(response, 1);
        else if (response.lease_sa >= 0) lease_acked[response.lease_sa] = response.lease;
      end
      if (!responding) begin
        ids.delete();
        foreach (responses[id]) if (responses[id].size() > 0 && responses[id][0].ready_at <= cycle) ids.push_back(id);
        if (ids.size() > 0) begin
          response = responses[ids[$urandom_range(ids.size()-1)]][0];
          responding = 1;
        end
      end
      bus.bvalid <= responding;
      bus.bid <= response.id;
      bus.bresp <= response.resp;

      bus.arready <= $urandom_range(9) != 0;
      bus.awready <= $urandom_range(9) != 0;
      bus.wready <= $urandom_range(9) != 0;
    endfunction

    function void complete_writes();
      int last_index;
      int delay;
      bit partial;
      burst_t request;
      while (writes.size() > 0) begin
        request = writes[0];
        if (wdata_q.size() < request.len + 1) return;
        partial = 0;
        for (int beat_index = 0; beat_index <= request.len; beat_index++)
          if (wstrb_q[beat_index] != '1) partial = 1;
        request.partial = partial;

        // Note a lease write, which counts once its OKAY response is taken
        request.lease_sa = -1;
        request.stray = 0;
        if (request.len == 0 && record_of(request.addr) >= 0 &&
            beat_base(request.addr) % CTX_RECORD_BYTES == CTX_OFF_SEQ_LEASE - CTX_OFF_SEQ_LEASE % 64 &&
            wstrb_q[0] == 64'hff << (CTX_OFF_SEQ_LEASE % 64)) begin
          request.lease_sa = record_of(request.addr);
          request.lease = wdata_q[0][8*(CTX_OFF_SEQ_LEASE%64)+:64];
          request.stray = stray_lease(request.lease_sa, request.lease);
        end
        request.resp = response_for(1, request.addr, request.len, partial, delay, request.error_beat,
                                    request.lease_sa, request.lease);
        if (record_of(request.addr) >= 0) begin
          int index = record_of(request.addr);
          record_writes[index] = record_writes.exists(index) ? record_writes[index] + 1 : 1;
          if (trace)
            $display("[%0d] record write SA %0d offset %0d, %0d beats, first strobes %h", cycle,
                     index, request.addr % CTX_RECORD_BYTES, request.len + 1, wstrb_q[0]);
        end

        if (partial) check_strobes(request, wstrb_q[0]);

        // Store nothing that an error response answers
        for (int beat_index = 0; beat_index <= request.len; beat_index++) begin
          if (wlast_q[beat_index] != (beat_index == request.len))
            fail($sformatf("AXI write at %h: wlast on beat %0d of %0d", request.addr, beat_index,
                           request.len + 1));
          for (int i = 0; i < 64; i++)
            if (wstrb_q[beat_index][i] && request.resp == 0)
              mem[beat_base(request.addr)+beat_index*64+i] = wdata_q[beat_index][8*i+:8];
        end
        if (msi_addr != 0 && request.addr <= msi_addr && msi_addr < request.addr + 64) begin
          msi_count++;
          msi_last_cycle = cycle;
          msi_issued.push_back(request.accepted_at);
          check_msi_write(wstrb_q[0], wdata_q[0], msi_addr - request.addr);
        end
        request.event_slot = -1;
        if (evt_bytes != 0 && request.addr >= evt_base && request.addr < evt_base + evt_bytes) begin
          if (request.resp == 0) last_event_write_cycle = cycle;
          event_written(request);
        end
        for (int i = 0; i <= request.len; i++) begin
          void'(wdata_q.pop_front());
          void'(wstrb_q.pop_front());
          void'(wlast_q.pop_front());
        end
        void'(writes.pop_front());
        if (delay == 0) delay = $urandom_range(write_latency_max, write_latency_min);
        request.ready_at = cycle + delay;
        responses[request.id].push_back(request);
        if (request.lease_sa >= 0)
          lease_open[request.lease_sa] = lease_open.exists(request.lease_sa) ?
              lease_open[request.lease_sa] + 1 : 1;
      end
    endfunction

    // Judge the record that a fill read of a record header returned
    function void note_fill(burst_t request);
      int index;
      longint unsigned base;
      byte unsigned flags;
      bit usable;
      index = record_of(request.addr);
      if (request.id[5] || index < 0 || beat_base(request.addr) % CTX_RECORD_BYTES != 0) return;
      base = ctx_base + longint'(index) * CTX_RECORD_BYTES;
      flags = read8(base + RECORD_FLAGS);
      usable = request.resp == 0 && read8(base + RECORD_VALID) != 0 && !flags[RECORD_FLAG_INBOUND] &&
          !flags[RECORD_FLAG_DELETED] && (read64(base + RECORD_EPOCH) & 'hffff_ffff) == ctx_epoch;
      if (record_owner.exists(index) && read8(base + RECORD_TENANT) != record_owner[index]) usable = 0;
      lease_usable[index] = usable;
    endfunction

    // Note an SA_ADD as the driver submits it
    function void note_sa_add(int index, int tenant, bit inbound);
      record_owner[index] = tenant;
      if (inbound) lease_added.delete(index);
      else lease_added[index] = 1 + seq_lease;
    endfunction

    function bit stray_lease(int index, longint unsigned value);
      lease_writes[index] = lease_writes.exists(index) ? lease_writes[index] + 1 : 1;
      lease_values[index].push_back(value);
      if (lease_added.exists(index) && lease_added[index] == value) begin
        lease_added.delete(index);
        lease_usable[index] = 1;
        return 0;
      end
      if (lease_usable.exists(index) && lease_usable[index]) return 0;
      stray_leases++;
      fail($sformatf("lease write of %0d to SA %0d, whose last fill found no usable outbound record",
                     value, index));
      return 1;
    endfunction

    // Only the MSI write and the lease write may leave bytes out
    function void check_strobes(burst_t request, logic [63:0] first);
      bit msi;
      msi = msi_addr != 0 && request.len == 0 && request.addr == beat_base(msi_addr) &&
          first == 64'hf << (msi_addr % 64);
      if (msi || request.lease_sa >= 0) return;
      strobe_errors++;
      if (strobe_errors <= 4)
        fail($sformatf("AXI write at %h, %0d beats, first strobes %h: partial strobes outside the MSI and lease writes",
                       request.addr, request.len + 1, first));
    endfunction

    // Slot of an event ring address, counted from the first slot not yet covered
    // Every slot that the engine may write lies within one ring of it.
    function longint event_slot(longint unsigned addr);
      longint slots;
      longint offset;
      slots = evt_bytes / 64;
      offset = (addr - evt_base) / 64;
      return evt_covered_upto + (offset - evt_covered_upto % slots + slots) % slots;
    endfunction

    // Check an event record write against the ring's room and the failed-slot rule
    function void event_written(ref burst_t request);
      request.event_slot = event_slot(request.addr);
      for (int beat_index = 0; beat_index <= request.len; beat_index++) begin
        longint slot;
        byte unsigned bytes[64];
        event_c item;
        slot = request.event_slot + beat_index;
        for (int i = 0; i < 64; i++) bytes[i] = wdata_q[beat_index][8*i+:8];
        item = parse_event(bytes);
        item.slot = slot;
        evt_accepts.push_back(request.accepted_at);
        if (slot >= evt_consumed + evt_bytes / 64)
          fail($sformatf("event record written to slot %0d, but the driver has consumed only %0d of a ring of %0d",
                         slot, evt_consumed, evt_bytes / 64));
        if (evt_in_flight.exists(slot))
          fail($sformatf("event slot %0d written again before its write has a response", slot));
        if (evt_answered_at.exists(slot))
          fail($sformatf("event slot %0d written again after an OKAY response: %s", slot, item.text()));
        if (evt_failures.exists(slot) && item.kind != EVT_EVENTS_LOST)
          fail($sformatf("failed event slot %0d written again with %s, expected an EVENTS_LOST record",
                         slot, item.text()));
        if (evt_failures.exists(slot) && !evt_rewrite_at.exists(slot))
          evt_rewrite_at[slot] = request.accepted_at;
        if (item.kind == EVT_NULL_SA) evt_null_issued.push_back(request.accepted_at);
        if (slot + 1 > evt_issued_upto) evt_issued_upto = slot + 1;
        if (evt_full_since < 0 && evt_issued_upto - evt_consumed >= evt_bytes / 64)
          evt_full_since = request.accepted_at;
        evt_writes[slot] = evt_writes.exists(slot) ? evt_writes[slot] + 1 : 1;
        evt_in_flight[slot] = 1;

        // Keep every refused event, which the engine must count as lost
        if (request.resp != 0 && item.kind != EVT_EVENTS_LOST) begin
          item.failed = 1;
          evt_lost.push_back(item);
        end
        if (trace)
          $display("[%0d] event slot %0d written (%s), answer %0d", cycle, slot, item.text(),
                   request.resp);
      end
    endfunction

    // Close the span of a full ring once the driver has made room
    function void note_consumed();
      if (evt_full_since < 0 || evt_issued_upto - evt_consumed >= evt_bytes / 64) return;
      evt_full_from.push_back(evt_full_since);
      evt_full_to.push_back(cycle);
      evt_full_since = -1;
    endfunction

    // The ring was full at some time in [from, to]
    function bit ring_full_within(longint from, longint to);
      if (evt_full_since >= 0 && evt_full_since <= to) return 1;
      foreach (evt_full_from[i])
        if (evt_full_from[i] <= to && evt_full_to[i] >= from) return 1;
      return 0;
    endfunction

    // NULL_SA records whose write was issued before a cycle
    function int null_issued_before(longint at);
      int count;
      count = 0;
      foreach (evt_null_issued[i]) if (evt_null_issued[i] < at) count++;
      return count;
    endfunction

    // Take the response of an event record write and advance the covered slots
    function void event_answered(burst_t request);
      for (int beat_index = 0; beat_index <= request.len; beat_index++) begin
        longint slot;
        slot = request.event_slot + beat_index;
        evt_in_flight.delete(slot);
        if (request.resp == 0) begin
          evt_answered_at[slot] = cycle;
          evt_issued_at[slot] = request.accepted_at;
        end else if (!evt_failures.exists(slot)) begin
          evt_failures[slot] = 1;
          evt_failed_at[slot] = cycle;
          evt_failed_issued[slot] = request.accepted_at;
        end else begin
          evt_failures[slot]++;
        end
      end
      while (evt_answered_at.exists(evt_covered_upto)) begin
        covered_at.push_back(cycle);
        covered_written.push_back(evt_issued_at[evt_covered_upto]);
        evt_covered_upto++;
      end
    endfunction

    // Event record writes accepted after a slot's first refused write and before its response
    function int issued_behind(longint slot);
      int count;
      count = 0;
      if (!evt_failed_at.exists(slot)) return 0;
      foreach (evt_accepts[i])
        if (evt_accepts[i] > evt_failed_issued[slot] && evt_accepts[i] < evt_failed_at[slot]) count++;
      return count;
    endfunction

    // Check MSI strobes and data
    function void check_msi_write(logic [63:0] strobes, logic [511:0] data, int offset);
      if (strobes != 64'hf << offset)
        fail($sformatf("MSI write strobes %h, expected the 4 bytes at offset %0d", strobes, offset));
      else if (data[8*offset+:32] != msi_data[31:0])
        fail($sformatf("MSI write data %h, expected %h", data[8*offset+:32], msi_data[31:0]));
    endfunction

    // Check the coalescing rule on records as EVT_PROD may cover them
    // Slack covers the write channel and the engine's own pipeline, which the rule leaves open.
    function void check_coalescing(int count, int timer, int slack);
      int next;
      int lower[$];
      int upper[$];
      bit reach[int][int];
      next = 0;
      foreach (msi_issued[k]) begin
        int covered;
        longint oldest;
        covered = 0;
        oldest = -1;
        while (next < covered_at.size() && covered_at[next] < msi_issued[k]) begin
          if (oldest < 0) oldest = covered_written[next];
          covered++;
          next++;
        end
        $display("MSI %0d at cycle %0d covers %0d records, oldest written %0d cycles before", k,
                 msi_issued[k], covered, msi_issued[k] - oldest);
      end

      // Split the covered records among the MSIs in order
      // An MSI may be decided up to slack cycles before its handshake, so a record covered in that
      // time may be signalled by it or by the next one. Every MSI needs a record of its own, and
      // fewer than the count only once the oldest of them has waited for the timer.
      foreach (msi_issued[k]) begin
        int early;
        int covered;
        early = 0;
        covered = 0;
        foreach (covered_at[i]) begin
          if (covered_at[i] < msi_issued[k]) covered = i + 1;
          if (covered_at[i] < msi_issued[k] - slack) early = i + 1;
        end
        lower.push_back(early);
        upper.push_back(covered);
      end
      foreach (msi_issued[k]) begin
        bit found;
        found = 0;
        for (int upto = lower[k]; upto <= upper[k]; upto++) begin
          for (int taken = 0; taken < upto; taken++) begin
            bit allowed;
            if (k == 0 ? taken != 0 : !reach[k-1].exists(taken)) continue;
            allowed = count == 0 || upto - taken >= count ||
                msi_issued[k] - covered_written[taken] >= timer - slack;
            if (allowed) begin
              reach[k][upto] = 1;
              found = 1;
              break;
            end
          end
        end
        if (!found) begin
          fail($sformatf("MSI %0d at cycle %0d signals no new record, or fewer than %0d before the oldest has waited %0d cycles, whichever records the MSIs before it took",
                         k, msi_issued[k], count, timer));
          reach[k][upper[k]] = 1;
        end
      end

      // Find late MSIs
      // A record behind a failed slot is due once it is covered, however long ago it was written.
      for (int i = 0; i < covered_at.size(); i++) begin
        longint limit;
        longint signalled;
        signalled = -1;
        foreach (msi_issued[k]) begin
          if (msi_issued[k] > covered_at[i]) begin
            signalled = msi_issued[k];
            break;
          end
        end
        limit = covered_written[i] + timer;
        if (count > 0 && i + count - 1 < covered_at.size() && covered_at[i+count-1] < limit)
          limit = covered_at[i+count-1];
        if (count == 0 || limit < covered_at[i]) limit = covered_at[i];
        limit += slack;
        if (signalled < 0 || signalled > limit)
          fail($sformatf("event record %0d covered at cycle %0d is signalled at %0d, latest allowed %0d",
                         i, covered_at[i], signalled, limit));
      end
    endfunction

    function bit busy();
      foreach (reads[id]) if (reads[id].size() > 0) return 1;
      foreach (responses[id]) if (responses[id].size() > 0) return 1;
      return writes.size() > 0 || wdata_q.size() > 0 || reading || responding;
    endfunction

    function string outstanding();
      int read_count;
      int response_count;
      read_count = 0;
      response_count = 0;
      foreach (reads[id]) read_count += reads[id].size();
      foreach (responses[id]) response_count += responses[id].size();
      return $sformatf("%0d reads, %0d writes without all their data, %0d write responses not taken, %0d W beats waiting",
                       read_count, writes.size(), response_count, wdata_q.size());
    endfunction
  endclass

  // AXI4-Lite master
  class lite_master_c;
    virtual tb_top_lite_if bus;
    std::semaphore lock;

    function new(virtual tb_top_lite_if bus);
      this.bus = bus;
      lock = new(1);
    endfunction

    function void idle();
      bus.awvalid <= 0;
      bus.wvalid <= 0;
      bus.arvalid <= 0;
      bus.bready <= 1;
      bus.rready <= 1;
      bus.awaddr <= 0;
      bus.araddr <= 0;
      bus.wdata <= 0;
      bus.wstrb <= 0;
    endfunction

    task write(logic [15:0] addr, logic [31:0] data, output logic [1:0] resp,
               input logic [3:0] strb = 4'hf);
      bit address_done;
      bit data_done;
      int waited;
      lock.get();
      bus.awaddr <= addr;
      bus.awvalid <= 1;
      bus.wdata <= data;
      bus.wstrb <= strb;
      bus.wvalid <= 1;
      address_done = 0;
      data_done = 0;
      waited = 0;
      while (!(address_done && data_done)) begin
        @(posedge bus.clk);
        if (bus.awvalid && bus.awready) begin
          address_done = 1;
          bus.awvalid <= 0;
        end
        if (bus.wvalid && bus.wready) begin
          data_done = 1;
          bus.wvalid <= 0;
        end
        if (++waited > 10000) begin
          fail($sformatf("AXI4-Lite write to %h not accepted", addr));
          break;
        end
      end
      waited = 0;
      do begin
        @(posedge bus.clk);
        waited++;
      end while (!bus.bvalid && waited < 10000);
      resp = bus.bresp;
      if (!bus.bvalid) fail($sformatf("AXI4-Lite write to %h has no response", addr));
      lock.put();
    endtask

    task read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
      int waited;
      lock.get();
      bus.araddr <= addr;
      bus.arvalid <= 1;
      waited = 0;
      do begin
        @(posedge bus.clk);
        waited++;
      end while (!bus.arready && waited < 10000);
      bus.arvalid <= 0;
      waited = 0;
      while (!bus.rvalid && waited < 10000) begin
        @(posedge bus.clk);
        waited++;
      end
      if (!bus.rvalid) fail($sformatf("AXI4-Lite read of %h has no response", addr));
      data = bus.rdata;
      resp = bus.rresp;
      lock.put();
    endtask

    task write_ok(logic [15:0] addr, logic [31:0] data);
      logic [1:0] resp;
      write(addr, data, resp);
      if (resp != 0) fail($sformatf("register write %h answered %0d", addr, resp));
    endtask

    task read_ok(logic [15:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      read(addr, data, resp);
      if (resp != 0) fail($sformatf("register read %h answered %0d", addr, resp));
    endtask

    task read64(logic [15:0] addr, output longint unsigned value);
      logic [31:0] low;
      logic [31:0] high;
      read_ok(addr, low);
      read_ok(addr + 4, high);
      value = {high, low};
    endtask
  endclass

  // Host driver: rings, doorbells, completions and events
  class command_driver_c;
    host_memory_c memory;
    lite_master_c lite;
    longint unsigned cmd_base = 64'h0000_0001_0000_0000;
    longint unsigned cpl_base = 64'h0000_0001_0010_0000;
    longint unsigned evt_base = 64'h0000_0001_0020_0000;
    longint unsigned ctx_base = 64'h0000_0002_0000_0000;
    longint unsigned msi_addr = 64'h0000_0001_00ff_0040;
    int cmd_log2 = 6;
    int cpl_log2 = 6;
    int evt_log2 = 8;
    int cmd_prod;
    int cpl_cons;
    int evt_cons;
    int cookie;
    int timeout_cycles = 200000;
    bit fetch_error_armed;
    bit completion_error_armed;
    bit completion_lost;
    bit producer_range_seen;
    event_c events[$];
    std::semaphore ring_lock;

    function new(host_memory_c memory, lite_master_c lite);
      this.memory = memory;
      this.lite = lite;
      ring_lock = new(1);
    endfunction

    task setup(int epoch, bit msi);
      cmd_prod = 0;
      cpl_cons = 0;
      evt_cons = 0;
      lite.write_ok(REG_CTX_EPOCH, epoch);
      memory.ctx_epoch = epoch;
      lite.write_ok(REG_CMD_BASE_LO, cmd_base[31:0]);
      lite.write_ok(REG_CMD_BASE_HI, cmd_base[63:32]);
      lite.write_ok(REG_CMD_SIZE, cmd_log2);
      lite.write_ok(REG_CPL_BASE_LO, cpl_base[31:0]);
      lite.write_ok(REG_CPL_BASE_HI, cpl_base[63:32]);
      lite.write_ok(REG_CPL_SIZE, cpl_log2);
      lite.write_ok(REG_EVT_BASE_LO, evt_base[31:0]);
      lite.write_ok(REG_EVT_BASE_HI, evt_base[63:32]);
      lite.write_ok(REG_EVT_SIZE, evt_log2);
      lite.write_ok(REG_CTX_BASE_LO, ctx_base[31:0]);
      lite.write_ok(REG_CTX_BASE_HI, ctx_base[63:32]);
      lite.write_ok(REG_MSI_ADDR_LO, msi_addr[31:0]);
      lite.write_ok(REG_MSI_ADDR_HI, msi_addr[63:32]);
      lite.write_ok(REG_MSI_DATA, 32'h00c0_ffee);
      lite.write_ok(REG_EVT_COAL_TIMER, 512);
      memory.msi_addr = msi_addr;
      memory.msi_data = 32'h00c0_ffee;
      memory.ctx_base = ctx_base;
      memory.evt_base = evt_base;
      memory.evt_bytes = 64 << evt_log2;

      // Clear the completion ring so a stale valid byte is never taken for a new one
      for (int i = 0; i < (128 << cpl_log2); i++) memory.write8(cpl_base + i, 0);
    endtask

    function void put_bytes(ref byte unsigned record[128], input int offset,
                            input longint unsigned value, input int size);
      for (int i = 0; i < size; i++) record[offset+i] = byte'(value >> (8 * i));
    endfunction

    // Take one command at a time through the rings, because callers can overlap and would
    // otherwise share the cookie and both ring indices.
    task submit(ref byte unsigned record[128], output byte unsigned completion[128]);
      ring_lock.get();
      submit_locked(record, completion);
      ring_lock.put();
    endtask

    task submit_locked(ref byte unsigned record[128], output byte unsigned completion[128]);
      int slot;
      int waited;
      logic [31:0] produced;
      cookie++;
      put_bytes(record, CMD_OFF_COOKIE, cookie, 4);
      if (record[CMD_OFF_OPCODE] == OP_SA_ADD)
        memory.note_sa_add({record[CMD_OFF_SA+1], record[CMD_OFF_SA]}, record[CMD_OFF_TENANT],
                           record[CMD_OFF_FLAGS][CMD_FLAG_DIR_IN]);
      slot = cmd_prod % (1 << cmd_log2);
      for (int i = 0; i < 128; i++) memory.write8(cmd_base + slot * 128 + i, record[i]);
      cmd_prod = (cmd_prod + 1) % (2 << cmd_log2);
      lite.write_ok(REG_CMD_PROD, cmd_prod);

      // Poll CPL_PROD, which may move only once the record is in memory
      slot = cpl_cons % (1 << cpl_log2);
      waited = 0;
      do begin
        lite.read_ok(REG_CPL_PROD, produced);
        waited += 8;
        if (produced == cpl_cons) repeat (8) @(posedge lite.bus.clk);
      end while (produced == cpl_cons && waited < timeout_cycles);
      for (int i = 0; i < 128; i++) completion[i] = memory.read8(cpl_base + slot * 128 + i);
      if (produced == cpl_cons) begin
        fail($sformatf("command %0d (opcode %0d) has no completion after %0d cycles", cookie,
                       record[0], waited));
        return;
      end
      if (produced != (cpl_cons + 1) % (2 << cpl_log2))
        fail($sformatf("CPL_PROD %0d after completion %0d", produced, cpl_cons + 1));

      // A completion write that memory refused leaves the entry as the driver left it
      completion_lost = completion_error_armed && completion[CPL_OFF_VALID] == 0;
      if (completion_lost) begin
        completion[CPL_OFF_STATUS] = 8'hff;
      end else begin
        coverage.sample_command(record[CMD_OFF_OPCODE], completion[CPL_OFF_STATUS]);
        if (completion[CPL_OFF_VALID] != 1)
          fail($sformatf("CPL_PROD moved to %0d before the completion record was written", produced));

        // Only valid and status are defined after a fetch error
        if (!(fetch_error_armed && completion[CPL_OFF_STATUS] == STATUS_MEM_ERROR) &&
            (completion[CPL_OFF_OPCODE] != record[0] ||
             {completion[7], completion[6], completion[5], completion[4]} != cookie ||
             completion[CPL_OFF_TENANT] != record[CMD_OFF_TENANT]))
          fail($sformatf("completion %0d copies opcode %0d tenant %0d wrongly", cookie,
                         completion[0], completion[2]));
      end
      memory.write8(cpl_base + slot * 128 + CPL_OFF_VALID, 0);
      cpl_cons = (cpl_cons + 1) % (2 << cpl_log2);
      lite.write_ok(REG_CPL_CONS, cpl_cons);
    endtask

    task tenant_set(tenant_c tenant, output int status);
      byte unsigned record[128];
      tenant_record(tenant, record);
      submit_status(record, status);
    endtask

    task submit_status(ref byte unsigned record[128], output int status);
      byte unsigned completion[128];
      submit(record, completion);
      status = completion[CPL_OFF_STATUS];
    endtask

    function void tenant_record(tenant_c tenant, ref byte unsigned record[128]);
      record = '{default: 0};
      record[CMD_OFF_OPCODE] = OP_TENANT_SET;
      record[CMD_OFF_TENANT] = tenant.number;
      record[TCMD_OFF_WEIGHT] = tenant.weight;
      record[TCMD_OFF_DEFAULT] = tenant.default_action;
      record[TCMD_OFF_MSHR_CAP] = tenant.mshr_cap;
      put_bytes(record, TCMD_OFF_BUF_MIN,
                tenant.buf_min | int'(tenant.buf_min_split) << TCMD_BUF_MIN_SPLIT_BIT, 4);
      put_bytes(record, TCMD_OFF_BUF_QUOTA, tenant.buf_quota, 4);
      put_bytes(record, TCMD_OFF_SA_BASE, tenant.sa_base, 2);
      put_bytes(record, TCMD_OFF_SA_COUNT, tenant.sa_count, 2);
      put_bytes(record, TCMD_OFF_OCCUPANCY_CAP, tenant.occupancy_cap, 2);
      record[TCMD_OFF_RATE_ENABLE] = tenant.rate_enable;
      put_bytes(record, TCMD_OFF_RATE, tenant.rate, 4);
      put_bytes(record, TCMD_OFF_BURST, tenant.burst, 4);
    endfunction

    // ChaCha20-Poly1305 takes bit 4 of the byte and leaves the AES suite bits zero
    function byte unsigned suite_mode(int suite, int mode);
      return byte'((suite == SUITE_CHACHA ? 8'h10 : suite) | (mode << 2));
    endfunction

    function void sa_record(sa_c sa, int tenant, ref byte unsigned record[128]);
      record = '{default: 0};
      record[CMD_OFF_OPCODE] = OP_SA_ADD;
      record[CMD_OFF_FLAGS] = (sa.dir << CMD_FLAG_DIR_IN) | (sa.natt << CMD_FLAG_NATT) |
          (sa.esn << CMD_FLAG_ESN);
      record[CMD_OFF_TENANT] = tenant;
      record[CMD_OFF_SUITE_MODE] = suite_mode(sa.suite, sa.mode);
      put_bytes(record, CMD_OFF_SA, sa.index, 2);
      put_bytes(record, CMD_OFF_WINDOW, sa.window, 2);

      // Byte strings go in wire order, integers little-endian
      for (int i = 0; i < 4; i++) record[CMD_OFF_SPI+i] = byte'(sa.spi >> (8 * i));
      // A 128-bit AES key sits in key bytes 16 to 31, after whatever bytes 0 to 15 hold
      for (int i = 0; i < 32; i++) record[CMD_OFF_KEY+i] = sa.key[i];
      for (int i = 0; i < 4; i++) record[CMD_OFF_SALT+i] = sa.salt_bytes[i];
      put_bytes(record, CMD_OFF_UDP_SRC, sa.udp_src, 2);
      put_bytes(record, CMD_OFF_UDP_DST, sa.udp_dst, 2);
      put_bytes(record, CMD_OFF_LIFE_BYTES_SOFT, sa.life[0], 8);
      put_bytes(record, CMD_OFF_LIFE_BYTES_HARD, sa.life[1], 8);
      put_bytes(record, CMD_OFF_LIFE_PKTS_SOFT, sa.life[2], 8);
      put_bytes(record, CMD_OFF_LIFE_PKTS_HARD, sa.life[3], 8);
      for (int i = 0; i < 16; i++) begin
        record[CMD_OFF_TUNNEL_SRC+i] = sa.tunnel_src[i];
        record[CMD_OFF_TUNNEL_DST+i] = sa.tunnel_dst[i];
      end
      record[CMD_OFF_TTL] = sa.ttl;
      record[CMD_OFF_DSCP] = sa.dscp;
    endfunction

    task sa_add(sa_c sa, int tenant, output int status);
      byte unsigned record[128];
      byte unsigned completion[128];
      sa_record(sa, tenant, record);
      submit(record, completion);
      status = completion[CPL_OFF_STATUS];
    endtask

    // Send the fields SA_UPDATE replaces and leave the ones it keeps as zero
    task sa_update(sa_c sa, int tenant, output int status);
      byte unsigned record[128];
      byte unsigned completion[128];
      sa_record(sa, tenant, record);
      record[CMD_OFF_OPCODE] = OP_SA_UPDATE;
      record[CMD_OFF_FLAGS] = 0;
      record[CMD_OFF_SUITE_MODE] = 0;
      put_bytes(record, CMD_OFF_WINDOW, 0, 2);
      put_bytes(record, CMD_OFF_SPI, 0, 4);
      submit(record, completion);
      status = completion[CPL_OFF_STATUS];
    endtask

    task sa_delete(int sa, int tenant, output int status);
      byte unsigned record[128];
      byte unsigned completion[128];
      record = '{default: 0};
      record[CMD_OFF_OPCODE] = OP_SA_DELETE;
      record[CMD_OFF_TENANT] = tenant;
      put_bytes(record, CMD_OFF_SA, sa, 2);
      submit(record, completion);
      status = completion[CPL_OFF_STATUS];
    endtask

    task flush(int tenant, output int status);
      byte unsigned record[128];
      byte unsigned completion[128];
      record = '{default: 0};
      record[CMD_OFF_OPCODE] = OP_FLUSH;
      record[CMD_OFF_TENANT] = tenant;
      submit(record, completion);
      status = completion[CPL_OFF_STATUS];
    endtask

    // Rewrite a stored sequence lease
    function void set_seq_lease(int sa, longint unsigned next);
      for (int i = 0; i < 8; i++)
        memory.write8(ctx_base + sa * CTX_RECORD_BYTES + CTX_OFF_SEQ_LEASE + i, byte'(next >> (8 * i)));
    endfunction

    task stats_read(bit by_tenant, int tenant, int sa, int dir, output int status,
                    output longint unsigned counters[14]);
      byte unsigned record[128];
      byte unsigned completion[128];
      record = '{default: 0};
      record[CMD_OFF_OPCODE] = OP_STATS_READ;
      record[CMD_OFF_FLAGS] = (dir << CMD_FLAG_DIR_IN) | (by_tenant << CMD_FLAG_BY_TENANT);
      record[CMD_OFF_TENANT] = tenant;
      put_bytes(record, CMD_OFF_SA, sa, 2);
      submit(record, completion);
      status = completion[CPL_OFF_STATUS];
      foreach (counters[i]) begin
        counters[i] = 0;
        for (int j = 7; j >= 0; j--)
          counters[i] = (counters[i] << 8) | completion[CPL_OFF_COUNTERS+8*i+j];
      end
    endtask

    // Read EVT_PROD, which counts modulo twice the ring
    task read_producer(output logic [31:0] produced);
      lite.read_ok(REG_EVT_PROD, produced);
      if (produced >= (2 << evt_log2)) begin
        if (!producer_range_seen)
          fail($sformatf("EVT_PROD reads %0d, outside 0 to %0d for a ring of %0d (reported once)",
                         produced, (2 << evt_log2) - 1, 1 << evt_log2));
        producer_range_seen = 1;
        produced = produced % (2 << evt_log2);
      end
    endtask

    // Take every event record up to EVT_PROD
    // Each slot taken is overwritten with a type that no event has, so that a slot that EVT_PROD
    // covers again without a new record shows up as an unexpected event.
    task collect_events();
      logic [31:0] produced;
      read_producer(produced);
      while (evt_cons != produced) begin
        event_c item;
        byte unsigned bytes[64];
        longint unsigned base;
        base = evt_base + (evt_cons % (1 << evt_log2)) * 64;
        for (int i = 0; i < 64; i++) bytes[i] = memory.read8(base + i);
        item = parse_event(bytes);
        item.slot = memory.evt_consumed;
        if (!memory.evt_answered_at.exists(item.slot))
          fail($sformatf("EVT_PROD %0d covers event slot %0d, which has no record answered OKAY",
                         produced, item.slot));
        memory.write8(base + EVT_OFF_TYPE, EVT_TYPE_CONSUMED);
        events.push_back(item);
        evt_cons = (evt_cons + 1) % (2 << evt_log2);
        memory.evt_consumed++;
      end
      lite.write_ok(REG_EVT_CONS, evt_cons);
      memory.note_consumed();
    endtask
  endclass
endpackage
