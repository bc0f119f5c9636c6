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

  logic running;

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

  logic link_valid;
  tag_t link_tag;
  chain_key_t link_key;
  logic link_to_lane;
  logic link_dest_net;
  logic link_cut_through;
  tag_gen_t link_gen;
  commit_info_t link_record;
  logic tail_known;
  chain_tail_t tail;

  mcx_commit_link #(
      .CHAIN_COUNT(CHAIN_COUNT)
  ) u_link (
      .clk(clk),
      .rst_n(rst_n),
      .dispatch(dispatch),
      .pool_valid(pool_valid),
      .pool_tag(pool_tag),
      .take(take),
      .running(running),
      .link_valid(link_valid),
      .link_tag(link_tag),
      .link_key(link_key),
      .link_to_lane(link_to_lane),
      .link_dest_net(link_dest_net),
      .link_cut_through(link_cut_through),
      .link_gen(link_gen),
      .link_record(link_record),
      .tail_known(tail_known),
      .tail(tail)
  );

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
  tag_t [LANES-1:0] progress_tag;
  logic [LANES-1:0][PAGE_COUNT_W:0] progress_cells;

  mcx_commit_lanes u_lanes (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .lane_done(lane_done),
      .done_valid(result_valid),
      .done(result),
      .progress_tag(progress_tag),
      .progress_cells(progress_cells)
  );

  // Feed the release candidates from the lanes' own progress flops, a cycle ahead of the latched
  // copy, so a first cell releases its packet sooner. Egress reads the latched copy, which is
  // current by the time the release reaches it.
  logic [LANES-1:0] report_valid;
  tag_t [LANES-1:0] report_tag;
  logic [LANES-1:0][PAGE_COUNT_W:0] report_cells;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_report
    assign report_valid[lane] = lane_done[lane].progress_valid;
    assign report_tag[lane]   = lane_done[lane].progress_tag;
    assign report_cells[lane] = lane_done[lane].progress_cells;
  end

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

  // ---------------------------------------------------------------------------------------------
  // Release to network egress

  logic [TAG_COUNT-1:0] release_ready;
  logic release_out_valid;
  tag_t release_out_tag;
  logic release_fully_written;
  logic release_staged;
  tag_t release_staged_tag;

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
      .out_tag(release_out_tag),
      .staged(release_staged),
      .staged_tag(release_staged_tag)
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
  assign net_release.fully_written = release_fully_written;

  // ---------------------------------------------------------------------------------------------
  // Commit

  logic [TAG_COUNT-1:0] commit_ready;
  logic decide_valid;
  tag_t decide_tag;
  logic decide_done;
  finish_entry_t decision;
  logic finish_ready;

  logic decide_staged;
  tag_t decide_staged_tag;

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
      .out_tag(decide_tag),
      .staged(decide_staged),
      .staged_tag(decide_staged_tag)
  );

  mcx_commit_decide u_decide (
      .decide_valid(decide_valid),
      .decide_tag(decide_tag),
      .commit_data(commit_data),
      .result_data(result_data),
      .finish_ready(finish_ready),
      .decision(decision),
      .decide_done(decide_done),
      .seq(seq)
  );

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

  mcx_commit_tags #(
      .TAG_COUNT(TAG_COUNT)
  ) u_tags (
      .clk(clk),
      .rst_n(rst_n),
      .link_valid(link_valid),
      .link_tag(link_tag),
      .link_key(link_key),
      .link_to_lane(link_to_lane),
      .link_dest_net(link_dest_net),
      .link_cut_through(link_cut_through),
      .link_gen(link_gen),
      .tail_known(tail_known),
      .tail_tag(tail.tag),
      .tail_gen(tail.gen),
      .result_valid(result_valid),
      .result_tag(result.tag),
      .progress_valid(report_valid),
      .progress_tag(report_tag),
      .progress_cells(report_cells),
      .release_staged(release_staged),
      .release_staged_tag(release_staged_tag),
      .release_valid(release_out_valid),
      .release_taken(net_release.ready),
      .release_tag(release_out_tag),
      .release_fully_written(release_fully_written),
      .started(net_release.started),
      .started_tag(net_release.started_tag),
      .started_gen(net_release.started_gen),
      .decide_staged(decide_staged),
      .decide_staged_tag(decide_staged_tag),
      .decide_done(decide_done),
      .decide_tag(decide_tag),
      .release_ready(release_ready),
      .commit_ready(commit_ready)
  );

  // ---------------------------------------------------------------------------------------------
  // Bytes released and not yet sent, returned per direction

  mcx_commit_unsent u_unsent (
      .clk(clk),
      .rst_n(rst_n),
      .drop_valid(drop_valid),
      .drop_dir(drop_dir),
      .drop_length(drop_length),
      .net_sent_valid(net_release.sent_valid),
      .net_sent_dir(net_release.sent_dir),
      .net_sent_length(net_release.sent_length),
      .host_sent_valid(host_release.sent_valid),
      .host_sent_dir(host_release.sent_dir),
      .host_sent_length(host_release.sent_length),
      .unsent_valid(unsent_valid),
      .unsent_bytes(unsent_bytes)
  );

endmodule
