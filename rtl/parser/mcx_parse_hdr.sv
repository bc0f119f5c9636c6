// Header parse pipeline

module mcx_parse_hdr
  import mcx_pkg::*;
  import mcx_parse_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        launch_valid,
    input  dir_e        launch_dir,
    input  window_t     launch_window,
    output logic        l3_valid,
    output ip_end_t     l3_ip_end,
    output logic        result_valid,
    output hdr_result_t result
);

  // Stage numbers count registers from the launch
  localparam int unsigned L3Stage = 3;
  localparam int unsigned Ipv4SumStage = 2 + sum_latency(IPV4_HDR_WORDS);
  localparam int unsigned WalkEndStage = L3Stage + EXT_STAGES;
  localparam int unsigned L4Stage = WalkEndStage + 2;
  localparam int unsigned WindowSumStage = WalkEndStage + sum_latency(WINDOW_WORDS);
  localparam int unsigned PseudoSumStage = WalkEndStage + 1 + sum_latency(PSEUDO_WORDS);
  localparam int unsigned RouteSumStage = WalkEndStage + 1 + sum_latency(ROUTE_WORDS);
  localparam int unsigned ResultStage = WindowSumStage > PseudoSumStage ?
      WindowSumStage : PseudoSumStage;

  logic        [           IPV4_HDR_WORDS-1:0][15:0] ipv4_words;
  logic        [             WINDOW_WORDS-1:0][15:0] window_words;
  logic        [             PSEUDO_WORDS-1:0][15:0] pseudo_words;
  logic        [16+$clog2(IPV4_HDR_WORDS)-1:0]       ipv4_sum;
  logic        [             WINDOW_SUM_W-1:0]       window_sum;
  logic        [             PSEUDO_SUM_W-1:0]       pseudo_sum;
  logic        [              ROUTE_WORDS-1:0][15:0] route_words;
  logic        [              ROUTE_SUM_W-1:0]       route_sum;
  logic        [                         16:0]       route_once;
  logic        [                         15:0]       route_fold;
  logic        [                         15:0]       route_aligned;
  logic                                              ipv4_bad;
  logic                                              ipv4_bad_aligned;
  logic        [                 EXT_STAGES:0]       walk_valid;
  hdr_state_t                                        walk_state       [EXT_STAGES+1];
  window_t                                           walk_window      [EXT_STAGES+1];
  logic                                              l4_valid;
  hdr_result_t                                       l4_result;
  hdr_result_t                                       l4_aligned;
  logic        [             WINDOW_SUM_W-1:0]       window_aligned;
  logic        [             PSEUDO_SUM_W-1:0]       pseudo_aligned;

  // Ethernet and IP
  mcx_parse_l3 u_l3 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(launch_valid),
      .in_dir(launch_dir),
      .in_window(launch_window),
      .ip_end_valid(l3_valid),
      .ip_end(l3_ip_end),
      .out_valid(walk_valid[0]),
      .out_state(walk_state[0]),
      .out_window(walk_window[0]),
      .ipv4_words(ipv4_words)
  );

  // IPv4 header checksum
  mcx_parse_sum #(
      .WORDS(IPV4_HDR_WORDS),
      .LEVELS_PER_STAGE(SUM_LEVELS_PER_STAGE)
  ) u_ipv4_sum (
      .clk  (clk),
      .words(ipv4_words),
      .sum  (ipv4_sum)
  );

  assign ipv4_bad = !sum_is_ones(32'(ipv4_sum));

  mcx_parse_delay #(
      .WIDTH(1),
      .DEPTH(ResultStage - Ipv4SumStage)
  ) u_ipv4_delay (
      .clk(clk),
      .rst_n(rst_n),
      .in_data(ipv4_bad),
      .out_data(ipv4_bad_aligned)
  );

  // Extension header walk
  for (genvar step = 0; step < EXT_STAGES; step++) begin : g_walk
    mcx_parse_ext u_ext (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(walk_valid[step]),
        .in_state(walk_state[step]),
        .in_window(walk_window[step]),
        .out_valid(walk_valid[step+1]),
        .out_state(walk_state[step+1]),
        .out_window(walk_window[step+1])
    );
  end

  // Upper layer
  mcx_parse_l4 u_l4 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(walk_valid[EXT_STAGES]),
      .in_state(walk_state[EXT_STAGES]),
      .in_window(walk_window[EXT_STAGES]),
      .window_words(window_words),
      .pseudo_words(pseudo_words),
      .route_words(route_words),
      .out_valid(l4_valid),
      .out_result(l4_result)
  );

  // UDP checksum parts
  mcx_parse_sum #(
      .WORDS(WINDOW_WORDS),
      .LEVELS_PER_STAGE(SUM_LEVELS_PER_STAGE)
  ) u_window_sum (
      .clk  (clk),
      .words(window_words),
      .sum  (window_sum)
  );

  mcx_parse_sum #(
      .WORDS(PSEUDO_WORDS),
      .LEVELS_PER_STAGE(SUM_LEVELS_PER_STAGE)
  ) u_pseudo_sum (
      .clk  (clk),
      .words(pseudo_words),
      .sum  (pseudo_sum)
  );

  // Final destination adjustment, folded before it waits for the result
  mcx_parse_sum #(
      .WORDS(ROUTE_WORDS),
      .LEVELS_PER_STAGE(SUM_LEVELS_PER_STAGE)
  ) u_route_sum (
      .clk  (clk),
      .words(route_words),
      .sum  (route_sum)
  );

  assign route_once = 17'(route_sum[15:0]) + 17'(route_sum[ROUTE_SUM_W-1:16]);
  assign route_fold = route_once[15:0] + 16'(route_once[16]);

  mcx_parse_delay #(
      .WIDTH(16),
      .DEPTH(ResultStage - RouteSumStage)
  ) u_route_delay (
      .clk(clk),
      .rst_n(rst_n),
      .in_data(route_fold),
      .out_data(route_aligned)
  );

  // Align everything to the last stage
  mcx_parse_delay #(
      .WIDTH(1),
      .DEPTH(ResultStage - L4Stage),
      .RESETTABLE(1'b1)
  ) u_valid_delay (
      .clk(clk),
      .rst_n(rst_n),
      .in_data(l4_valid),
      .out_data(result_valid)
  );

  mcx_parse_delay #(
      .WIDTH($bits(hdr_result_t)),
      .DEPTH(ResultStage - L4Stage)
  ) u_result_delay (
      .clk(clk),
      .rst_n(rst_n),
      .in_data(l4_result),
      .out_data(l4_aligned)
  );

  mcx_parse_delay #(
      .WIDTH(WINDOW_SUM_W),
      .DEPTH(ResultStage - WindowSumStage)
  ) u_window_delay (
      .clk(clk),
      .rst_n(rst_n),
      .in_data(window_sum),
      .out_data(window_aligned)
  );

  mcx_parse_delay #(
      .WIDTH(PSEUDO_SUM_W),
      .DEPTH(ResultStage - PseudoSumStage)
  ) u_pseudo_delay (
      .clk(clk),
      .rst_n(rst_n),
      .in_data(pseudo_sum),
      .out_data(pseudo_aligned)
  );

  always_comb begin
    result = l4_aligned;
    result.ipv4_bad = ipv4_bad_aligned && l4_aligned.fields.l3 == L3_IPV4;
    result.header_sum = HEADER_SUM_W'(window_aligned) + HEADER_SUM_W'(pseudo_aligned);
    result.fields.dst_adjust = route_aligned;
  end

endmodule
