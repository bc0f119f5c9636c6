// Commit order proof harness

module mcx_commit_formal
  import mcx_pkg::*;
  import mcx_commit_pkg::*;
#(
    parameter int unsigned TAG_COUNT = 4,
    parameter int unsigned CHAIN_COUNT = 2,
    parameter int unsigned FINISH_DEPTH = 2,
    parameter int unsigned LANES_USED = 2
) (
    input logic                                     clk,
    input logic                                     rst_n,
    // Dispatch
    input logic                                     dispatch_valid,
    input slot_t                                    dispatch_slot,
    input tenant_t                                  dispatch_tenant,
    input dir_e                                     dispatch_dir,
    input dest_e                                    dispatch_dest,
    input drop_reason_e                             dispatch_drop_reason,
    input logic                                     dispatch_to_lane,
    input logic                                     dispatch_cut_through,
    input logic                                     dispatch_version,
    // Lanes
    input logic         [LANES-1:0]                 lane_valid,
    input lane_done_t   [LANES-1:0]                 lane_result,
    input logic         [LANES-1:0]                 lane_progress_valid,
    input tag_t         [LANES-1:0]                 lane_progress_tag,
    input logic         [LANES-1:0][PAGE_COUNT_W:0] lane_progress_cells,
    // Replay check
    input logic                                     seq_req_ready,
    input logic                                     seq_resp_valid,
    input logic                                     seq_resp_replay,
    // Egress ports
    input logic         [ DIRS-1:0]                 port_ready,
    input logic         [ DIRS-1:0]                 port_started,
    input tag_t         [ DIRS-1:0]                 port_started_tag,
    input tag_gen_t     [ DIRS-1:0]                 port_started_gen,
    input logic                                     drop_free_ready
);

  logic initialized = 1'b0;
  // verilator lint_off UNUSEDSIGNAL
  logic [DIRS-1:0] unsent_valid;
  logic [DIRS-1:0][PKT_LEN_W+1:0] unsent_bytes;
  // verilator lint_on UNUSEDSIGNAL

  mcx_tag_if dispatch ();
  mcx_lane_done_if lane_done[LANES] ();
  mcx_seq_commit_if seq ();
  mcx_release_if net_release ();
  mcx_release_if host_release ();
  mcx_unpin_if unpin ();
  mcx_stat_if stat ();
  mcx_page_free_if drop_free ();

  // Start in reset
  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    if (!initialized) begin
      assume (!rst_n);
    end
  end

  // Feed two lanes only; the intake passes one result a cycle, so two lanes already give every
  // order of results it can deliver
  always_comb begin
    for (int lane = LANES_USED; lane < LANES; lane++) begin
      assume (!lane_valid[lane] && !lane_progress_valid[lane]);
    end
  end

  // Use only the SA chains and tags that exist at this size
  always_comb begin
    assume (dispatch_slot < slot_t'(CHAIN_COUNT));
    for (int lane = 0; lane < LANES; lane++) begin
      assume (lane_result[lane].tag < tag_t'(TAG_COUNT));
      assume (lane_progress_tag[lane] < tag_t'(TAG_COUNT));
    end
    for (int d = 0; d < DIRS; d++) begin
      assume (port_started_tag[d] < tag_t'(TAG_COUNT));
    end
  end

  // Drive the dispatch port; fields commit never orders by are held at zero
  assign dispatch.valid = dispatch_valid;
  assign dispatch.chain_is_sa = 1'b1;
  assign dispatch.chain_slot = dispatch_slot;
  assign dispatch.tenant = dispatch_tenant;
  assign dispatch.dir = dispatch_dir;
  assign dispatch.sa = '0;
  assign dispatch.sa_valid = 1'b1;
  assign dispatch.version = dispatch_version;
  assign dispatch.dest = dispatch_dest;
  assign dispatch.host_status = host_status_e'(0);
  assign dispatch.drop_reason = dispatch_drop_reason;
  assign dispatch.to_lane = dispatch_to_lane;
  assign dispatch.lane = '0;
  assign dispatch.cut_through_ok = dispatch_cut_through;
  assign dispatch.head = '0;
  assign dispatch.tail = '0;
  assign dispatch.pages = PAGE_COUNT_W'(1);
  assign dispatch.length = PKT_LEN_W'(64);
  assign dispatch.out_length = PKT_LEN_W'(64);
  assign dispatch.seq = '0;
  assign dispatch.window = '0;

  // Drive the lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign lane_done[lane].done_valid = lane_valid[lane];
    assign lane_done[lane].done = lane_result[lane];
    assign lane_done[lane].progress_valid = lane_progress_valid[lane];
    assign lane_done[lane].progress_tag = lane_progress_tag[lane];
    assign lane_done[lane].progress_cells = lane_progress_cells[lane];
  end

  // Drive the replay check and the egress ports
  assign seq.req_ready = seq_req_ready;
  assign seq.resp_valid = seq_resp_valid;
  assign seq.resp_replay = seq_resp_replay;

  assign net_release.ready = port_ready[0];
  assign net_release.started = port_started[0];
  assign net_release.started_tag = port_started_tag[0];
  assign net_release.started_gen = port_started_gen[0];
  assign net_release.sent_valid = 1'b0;
  assign net_release.sent_dir = DIR_OUT;
  assign net_release.sent_length = '0;

  assign host_release.ready = port_ready[1];
  assign host_release.started = port_started[1];
  assign host_release.started_tag = port_started_tag[1];
  assign host_release.started_gen = port_started_gen[1];
  assign host_release.sent_valid = 1'b0;
  assign host_release.sent_dir = DIR_OUT;
  assign host_release.sent_length = '0;

  assign drop_free.ready = drop_free_ready;

  mcx_commit #(
      .FINISH_DEPTH(FINISH_DEPTH),
      .TAG_COUNT(TAG_COUNT),
      .CHAIN_COUNT(CHAIN_COUNT)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .dispatch(dispatch),
      .lane_done(lane_done),
      .seq(seq),
      .net_release(net_release),
      .host_release(host_release),
      .unpin(unpin),
      .stat(stat),
      .drop_free(drop_free),
      .unsent_valid(unsent_valid),
      .unsent_bytes(unsent_bytes)
  );

endmodule
