// Commit and reorder

module mcx_commit
  import mcx_pkg::*;
  import mcx_commit_pkg::*;
#(
    parameter int unsigned FINISH_DEPTH = 8,
    parameter int unsigned TAG_COUNT = TAGS,
    parameter int unsigned CHAIN_COUNT = CHAIN_KEYS
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
           mcx_tag_if.sink                                    dispatch,
           mcx_lane_done_if.sink                              lane_done   [LANES],
           mcx_seq_commit_if.client                           seq,
           mcx_release_if.source                              net_release,
           mcx_release_if.source                              host_release,
           mcx_unpin_if.source                                unpin,
           mcx_stat_if.source                                 stat,
           mcx_page_free_if.source                            drop_free,
    output logic                    [DIRS-1:0]                unsent_valid,
    output logic                    [DIRS-1:0][PKT_LEN_W+1:0] unsent_bytes
);

  localparam int unsigned RETIRE_SOURCES = 3;
  localparam int unsigned RETIRE_RELEASE = 0;
  localparam int unsigned RETIRE_COMMIT = 1;
  localparam int unsigned RETIRE_STARTED = 2;

  // Tag state
  logic [TAG_COUNT-1:0] live;
  logic [TAG_COUNT-1:0] pred_done;
  logic [TAG_COUNT-1:0] has_succ;
  logic [TAG_COUNT-1:0] retired;
  logic [TAG_COUNT-1:0] lane_done_seen;
  logic [TAG_COUNT-1:0] written_first;
  logic [TAG_COUNT-1:0] released;
  logic [TAG_COUNT-1:0] dest_net;
  logic [TAG_COUNT-1:0] cut_through;
  tag_t succ[TAG_COUNT];
  tag_gen_t gen[TAG_COUNT];
  chain_key_t key[TAG_COUNT];

  logic running;

  // Retire events: a tag becomes done for its successor
  logic [RETIRE_SOURCES-1:0] retire_valid;
  tag_t retire_tag[RETIRE_SOURCES];
  logic [TAG_COUNT-1:0] retire_set;
  logic [TAG_COUNT-1:0] succ_done_set;

  // Leave reset one cycle before any port accepts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Dispatch and chain link

  logic pool_valid;
  tag_t pool_tag;
  logic take;
  logic free_valid;
  tag_t free_tag;
  // verilator lint_off UNUSEDSIGNAL
  logic [TAG_W:0] pool_count;
  // verilator lint_on UNUSEDSIGNAL

  mcx_commit_pool #(
      .TAG_COUNT(TAG_COUNT)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .free_valid(pool_valid),
      .free_tag(pool_tag),
      .take(take),
      .give(free_valid),
      .give_tag(free_tag),
      .free_count(pool_count)
  );

  assign dispatch.free_valid = running && pool_valid;
  assign dispatch.free_tag = pool_tag;
  assign dispatch.ready = running && pool_valid;
  assign take = dispatch.valid && dispatch.ready;

  chain_key_t take_key;
  logic link_valid;
  tag_t link_tag;
  chain_key_t link_key;
  logic link_bypass;
  chain_tail_t link_bypass_tail;
  logic link_to_lane;
  logic link_dest_net;
  logic link_cut_through;
  commit_info_t link_info;
  commit_info_t link_record;
  chain_tail_t tail_read;
  logic [CHAIN_COUNT-1:0] tail_written;
  logic tail_known;
  chain_tail_t tail;
  tag_gen_t link_gen;
  logic tail_open;
  logic link_made;

  assign take_key = chain_key(
      dispatch.chain_is_sa, dispatch.chain_slot, dispatch.dir, dispatch.tenant
  );

  // Register the dispatch; a tail written last cycle is forwarded around the RAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_valid <= 1'b0;
    end else begin
      link_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      link_tag <= dispatch.free_tag;
      link_key <= take_key;
      link_bypass <= link_valid && link_key == take_key;
      tail_known <= tail_written[take_key] || (link_valid && link_key == take_key);
      link_bypass_tail <= '{tag: link_tag, gen: link_gen};
      link_to_lane <= dispatch.to_lane;
      link_dest_net <= dispatch.dest == DEST_NET && dispatch.drop_reason == DROP_NONE;
      link_cut_through <= dispatch.cut_through_ok;
      link_info.packet.head <= dispatch.head;
      link_info.packet.tail <= dispatch.tail;
      link_info.packet.pages <= dispatch.pages;
      link_info.packet.length <= dispatch.length;
      link_info.packet.out_length <= dispatch.out_length;
      link_info.packet.tenant <= dispatch.tenant;
      link_info.packet.dir <= dispatch.dir;
      link_info.packet.sa <= dispatch.sa;
      link_info.packet.sa_valid <= dispatch.sa_valid;
      link_info.packet.host_status <= dispatch.host_status;
      link_info.packet.lane <= dispatch.lane;
      link_info.slot <= dispatch.chain_slot;
      link_info.pinned <= dispatch.chain_is_sa;
      link_info.version <= dispatch.version;
      link_info.seq <= dispatch.seq;
      link_info.window <= dispatch.window;
      link_info.drop_reason <= dispatch.drop_reason;
      link_info.dest <= dispatch.dest;
      link_info.to_lane <= dispatch.to_lane;
    end
  end

  // Last dispatched tag of every chain
  mcx_ram_1r1w #(
      .DEPTH(CHAIN_COUNT),
      .WIDTH($bits(chain_tail_t))
  ) u_tails (
      .clk  (clk),
      .ren  (take),
      .raddr(take_key),
      .rdata(tail_read),
      .wen  (link_valid),
      .waddr(link_key),
      .wdata({link_tag, link_gen})
  );

  // Chains never dispatched to since reset have no tail
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_written <= '0;
    end else if (link_valid) begin
      tail_written[link_key] <= 1'b1;
    end
  end

  // Link behind the tail only while it waits for its own turn. The chain key check keeps a stale
  // tail whose generation has wrapped from linking across chains.
  assign tail = link_bypass ? link_bypass_tail : tail_read;
  assign link_gen = gen[link_tag] + 1'b1;
  assign tail_open = tail_known && live[tail.tag] && gen[tail.tag] == tail.gen && key[tail.tag] == link_key &&
      !retired[tail.tag] && !retire_set[tail.tag];
  assign link_made = link_valid && tail_open;

  always_comb begin
    link_record = link_info;
    link_record.packet.gen = link_gen;
  end

  // ---------------------------------------------------------------------------------------------
  // Packet records

  logic release_read;
  tag_t release_read_tag;
  release_info_t release_read_data;
  release_info_t release_data;
  logic commit_read;
  tag_t commit_read_tag;
  commit_info_t commit_read_data;
  commit_info_t commit_data;
  lane_result_t result_read_data;
  lane_result_t result_data;

  mcx_ram_1r1w #(
      .DEPTH(TAG_COUNT),
      .WIDTH($bits(release_info_t))
  ) u_release_info (
      .clk  (clk),
      .ren  (release_read),
      .raddr(release_read_tag),
      .rdata(release_read_data),
      .wen  (link_valid),
      .waddr(link_tag),
      .wdata(link_record.packet)
  );

  mcx_ram_1r1w #(
      .DEPTH(TAG_COUNT),
      .WIDTH($bits(commit_info_t))
  ) u_commit_info (
      .clk  (clk),
      .ren  (commit_read),
      .raddr(commit_read_tag),
      .rdata(commit_read_data),
      .wen  (link_valid),
      .waddr(link_tag),
      .wdata(link_record)
  );

  mcx_commit_hold #(
      .WIDTH($bits(release_info_t))
  ) u_release_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .read (release_read),
      .rdata(release_read_data),
      .data (release_data)
  );

  mcx_commit_hold #(
      .WIDTH($bits(commit_info_t))
  ) u_commit_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .read (commit_read),
      .rdata(commit_read_data),
      .data (commit_data)
  );

  // ---------------------------------------------------------------------------------------------
  // Lane results and progress

  logic result_valid;
  // Next header and tail are for the framer and the buffer, not for commit
  // verilator lint_off UNUSEDSIGNAL
  lane_done_t result;
  // verilator lint_on UNUSEDSIGNAL
  logic [LANES-1:0] progress_valid;
  tag_t [LANES-1:0] progress_tag;
  logic [LANES-1:0][PAGE_COUNT_W:0] progress_cells;
  logic [TAG_COUNT-1:0] written_set;

  mcx_commit_lanes u_lanes (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .lane_done(lane_done),
      .done_valid(result_valid),
      .done(result),
      .progress_valid(progress_valid),
      .progress_tag(progress_tag),
      .progress_cells(progress_cells)
  );

  mcx_ram_1r1w #(
      .DEPTH(TAG_COUNT),
      .WIDTH($bits(lane_result_t))
  ) u_results (
      .clk  (clk),
      .ren  (commit_read),
      .raddr(commit_read_tag),
      .rdata(result_read_data),
      .wen  (result_valid),
      .waddr(result.tag),
      .wdata({result.icv_ok, result.pad_ok, result.out_length})
  );

  mcx_commit_hold #(
      .WIDTH($bits(lane_result_t))
  ) u_result_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .read (commit_read),
      .rdata(result_read_data),
      .data (result_data)
  );

  // Note a first output cell
  always_comb begin
    written_set = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (progress_valid[lane] && progress_cells[lane] != '0) begin
        written_set[progress_tag[lane]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Release to network egress

  logic [TAG_COUNT-1:0] release_ready;
  logic release_out_valid;
  tag_t release_out_tag;
  logic release_handshake;

  // A first cell reported this cycle counts at once, so a cut-through release skips the flag
  assign release_ready = live & dest_net & pred_done & ~released & (written_first | written_set) &
      (cut_through | lane_done_seen);
  assign release_handshake = release_out_valid && net_release.ready;

  mcx_commit_pick #(
      .TAG_COUNT(TAG_COUNT)
  ) u_release_pick (
      .clk(clk),
      .rst_n(rst_n),
      .candidates(release_ready),
      .out_taken(net_release.ready),
      .read(release_read),
      .read_tag(release_read_tag),
      .out_valid(release_out_valid),
      .out_tag(release_out_tag)
  );

  assign net_release.valid = release_out_valid;
  assign net_release.tag = release_out_tag;
  assign net_release.gen = release_data.gen;
  assign net_release.head = release_data.head;
  assign net_release.tail = release_data.tail;
  assign net_release.pages = release_data.pages;
  assign net_release.length = release_data.length;
  assign net_release.out_length = release_data.out_length;
  assign net_release.tenant = release_data.tenant;
  assign net_release.dir = release_data.dir;
  assign net_release.sa = release_data.sa;
  assign net_release.sa_valid = release_data.sa_valid;
  assign net_release.host_status = release_data.host_status;
  assign net_release.lane = release_data.lane;
  assign net_release.fully_written = lane_done_seen[release_out_tag];

  // ---------------------------------------------------------------------------------------------
  // Commit

  logic [TAG_COUNT-1:0] commit_ready;
  logic decide_valid;
  tag_t decide_tag;
  logic decide_done;
  finish_entry_t decision;
  logic finish_ready;
  logic icv_fail;
  logic pad_fail;

  // Network packets commit once released and written, all others in chain order
  assign commit_ready = live & lane_done_seen & ((dest_net & released) | (~dest_net & pred_done));

  mcx_commit_pick #(
      .TAG_COUNT(TAG_COUNT)
  ) u_commit_pick (
      .clk(clk),
      .rst_n(rst_n),
      .candidates(commit_ready),
      .out_taken(decide_done),
      .read(commit_read),
      .read_tag(commit_read_tag),
      .out_valid(decide_valid),
      .out_tag(decide_tag)
  );

  // Decide: dispatch drop, then ICV, then padding, then the replay answer at finish
  logic inbound_lane;

  assign inbound_lane = commit_data.packet.dir == DIR_IN && commit_data.to_lane;
  assign icv_fail = inbound_lane && !result_data.icv_ok;
  assign pad_fail = inbound_lane && !result_data.pad_ok;

  always_comb begin
    decision.tag = decide_tag;
    decision.packet = commit_data.packet;
    if (inbound_lane) begin
      decision.packet.out_length = result_data.out_length;
    end
    decision.slot = commit_data.slot;
    decision.pinned = commit_data.pinned;
    decision.version = commit_data.version;
    decision.replay_check = 1'b0;
    decision.drop_reason = DROP_NONE;
    if (commit_data.drop_reason != DROP_NONE) begin
      decision.kind = FINISH_DROP;
      decision.drop_reason = commit_data.drop_reason;
    end else if (commit_data.dest == DEST_NET) begin
      decision.kind = FINISH_NET;
    end else if (icv_fail) begin
      decision.kind = FINISH_DROP;
      decision.drop_reason = DROP_ICV;
    end else if (pad_fail) begin
      decision.kind = FINISH_DROP;
      decision.drop_reason = DROP_PADDING;
    end else begin
      decision.kind = FINISH_HOST;
      decision.replay_check = inbound_lane;
    end
  end

  // Ask for the replay check and window update together with the push, so answers stay in order
  assign decide_done = decide_valid && finish_ready && (!decision.replay_check || seq.req_ready);

  assign seq.req_valid = decide_valid && decision.replay_check && finish_ready;
  assign seq.req_slot = commit_data.slot;
  assign seq.req_seq = commit_data.seq;
  assign seq.req_window = commit_data.window;
  assign seq.req_update = 1'b1;

  logic host_valid;
  tag_t host_tag;
  release_info_t host_info;
  logic drop_valid;
  dir_e drop_dir;
  pkt_len_t drop_length;

  mcx_commit_finish #(
      .DEPTH(FINISH_DEPTH)
  ) u_finish (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(decide_done),
      .push_ready(finish_ready),
      .push_entry(decision),
      .resp_valid(seq.resp_valid),
      .resp_replay(seq.resp_replay),
      .host_valid(host_valid),
      .host_ready(host_release.ready),
      .host_tag(host_tag),
      .host_info(host_info),
      .unpin(unpin),
      .stat(stat),
      .drop_free(drop_free),
      .drop_valid(drop_valid),
      .drop_dir(drop_dir),
      .drop_length(drop_length)
  );

  assign free_valid = decide_done;
  assign free_tag = decide_tag;

  // Host releases are always fully written
  assign host_release.valid = host_valid;
  assign host_release.tag = host_tag;
  assign host_release.gen = host_info.gen;
  assign host_release.head = host_info.head;
  assign host_release.tail = host_info.tail;
  assign host_release.pages = host_info.pages;
  assign host_release.length = host_info.length;
  assign host_release.out_length = host_info.out_length;
  assign host_release.tenant = host_info.tenant;
  assign host_release.dir = host_info.dir;
  assign host_release.sa = host_info.sa;
  assign host_release.sa_valid = host_info.sa_valid;
  assign host_release.host_status = host_info.host_status;
  assign host_release.lane = host_info.lane;
  assign host_release.fully_written = 1'b1;

  // Written notices and lane progress to both ports
  assign net_release.written_valid = result_valid;
  assign net_release.written_tag = result.tag;
  assign net_release.lane_tag = progress_tag;
  assign net_release.lane_cells = progress_cells;
  assign host_release.written_valid = result_valid;
  assign host_release.written_tag = result.tag;
  assign host_release.lane_tag = progress_tag;
  assign host_release.lane_cells = progress_cells;

  // ---------------------------------------------------------------------------------------------
  // Retire and tag state

  logic started_open;

  // A network packet retires when released fully written, when its egress starts it, or at its
  // commit, whichever comes first; every other packet retires at its commit decision.
  assign started_open = net_release.started && live[net_release.started_tag] &&
      gen[net_release.started_tag] == net_release.started_gen &&
      released[net_release.started_tag] && !retired[net_release.started_tag];

  assign retire_valid[RETIRE_RELEASE] = release_handshake && lane_done_seen[release_out_tag];
  assign retire_tag[RETIRE_RELEASE] = release_out_tag;
  assign retire_valid[RETIRE_COMMIT] = decide_done && !retired[decide_tag];
  assign retire_tag[RETIRE_COMMIT] = decide_tag;
  assign retire_valid[RETIRE_STARTED] = started_open;
  assign retire_tag[RETIRE_STARTED] = net_release.started_tag;

  always_comb begin
    retire_set = '0;
    succ_done_set = '0;
    for (int source = 0; source < RETIRE_SOURCES; source++) begin
      if (retire_valid[source]) begin
        retire_set[retire_tag[source]] = 1'b1;
        if (has_succ[retire_tag[source]]) begin
          succ_done_set[succ[retire_tag[source]]] = 1'b1;
        end
      end
    end
  end

  logic [TAG_COUNT-1:0] link_onehot;
  logic [TAG_COUNT-1:0] tail_onehot;
  logic [TAG_COUNT-1:0] result_onehot;
  logic [TAG_COUNT-1:0] released_onehot;
  logic [TAG_COUNT-1:0] free_onehot;

  always_comb begin
    link_onehot = '0;
    tail_onehot = '0;
    result_onehot = '0;
    released_onehot = '0;
    free_onehot = '0;
    link_onehot[link_tag] = link_valid;
    tail_onehot[tail.tag] = link_made;
    result_onehot[result.tag] = result_valid;
    released_onehot[release_out_tag] = release_handshake;
    free_onehot[decide_tag] = decide_done;
  end

  // Tag flags; a new tag starts clean, and later events on it are applied over that
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      pred_done <= '0;
      has_succ <= '0;
      retired <= '0;
      lane_done_seen <= '0;
      written_first <= '0;
      released <= '0;
      dest_net <= '0;
      cut_through <= '0;
    end else begin
      live <= (live & ~free_onehot) | link_onehot;
      pred_done <= (pred_done & ~link_onehot) | (link_onehot & {TAG_COUNT{!link_made}}) | succ_done_set;
      has_succ <= (has_succ & ~link_onehot) | tail_onehot;
      retired <= (retired & ~link_onehot) | retire_set;
      lane_done_seen <= (lane_done_seen & ~link_onehot) | (link_onehot & {TAG_COUNT{!link_to_lane}}) |
          result_onehot;
      written_first <= (written_first & ~link_onehot) | (link_onehot & {TAG_COUNT{!link_to_lane}}) |
          written_set | result_onehot;
      released <= (released & ~link_onehot) | released_onehot;
      dest_net <= (dest_net & ~link_onehot) | (link_onehot & {TAG_COUNT{link_dest_net}});
      cut_through <= (cut_through & ~link_onehot) | (link_onehot & {TAG_COUNT{link_cut_through}});
    end
  end

  // Generations and chain keys are written only at dispatch; a generation need not start at zero
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TAG_COUNT; t++) begin
        gen[t] <= '0;
      end
    end else if (link_valid) begin
      gen[link_tag] <= link_gen;
    end
  end

  always_ff @(posedge clk) begin
    if (link_valid) begin
      key[link_tag] <= link_key;
    end
    if (link_made) begin
      succ[tail.tag] <= link_tag;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bytes released and not yet sent, returned per direction

  logic [DIRS-1:0] unsent_next_valid;
  logic [DIRS-1:0][PKT_LEN_W+1:0] unsent_next_bytes;

  always_comb begin
    unsent_next_valid = '0;
    unsent_next_bytes = '0;
    if (drop_valid) begin
      unsent_next_valid[drop_dir] = 1'b1;
      unsent_next_bytes[drop_dir] = unsent_next_bytes[drop_dir] + (PKT_LEN_W + 2)'(drop_length);
    end
    if (net_release.sent_valid) begin
      unsent_next_valid[net_release.sent_dir] = 1'b1;
      unsent_next_bytes[net_release.sent_dir] = unsent_next_bytes[net_release.sent_dir] +
          (PKT_LEN_W + 2)'(net_release.sent_length);
    end
    if (host_release.sent_valid) begin
      unsent_next_valid[host_release.sent_dir] = 1'b1;
      unsent_next_bytes[host_release.sent_dir] = unsent_next_bytes[host_release.sent_dir] +
          (PKT_LEN_W + 2)'(host_release.sent_length);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unsent_valid <= '0;
      unsent_bytes <= '0;
    end else begin
      unsent_valid <= unsent_next_valid;
      unsent_bytes <= unsent_next_bytes;
    end
  end

endmodule
