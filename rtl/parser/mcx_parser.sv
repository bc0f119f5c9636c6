// Ingress frame parser

module mcx_parser
  import mcx_pkg::*;
  import mcx_parse_pkg::*;
#(
    parameter int unsigned RESULT_DEPTH = 32,
    parameter int unsigned END_DEPTH = 16,
    parameter int unsigned HDR_DEPTH = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               enable,
          mcx_axis_if.sink    s_beat,
          mcx_axis_if.source  m_beat,
          mcx_parse_if.source m_parse
);

  localparam int unsigned OwedWidth = $clog2(RESULT_DEPTH + 1);
  localparam int unsigned BeatSumLatency = sum_latency_open(BEAT_WORDS);
  localparam logic [BEAT_INDEX_W-1:0] LastIndex = '1;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    ingress_user_t     user;
  } beat_t;

  typedef struct packed {
    parse_result_t result;
    ingress_user_t user;
  } parse_out_t;

  // Input gating and register slice
  logic  active;
  logic  input_open;
  logic  in_allowed;
  logic  in_slice_ready;
  beat_t in_beat;
  beat_t head;
  logic  head_valid;
  logic  head_ready;

  assign in_allowed = active && (enable || input_open);
  assign s_beat.tready = in_slice_ready && in_allowed;
  assign in_beat = '{
          data: s_beat.tdata,
          keep: s_beat.tkeep,
          last: s_beat.tlast,
          user: ingress_user_t'(s_beat.tuser)
      };

  // Disabling takes effect only between frames
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      input_open <= 1'b0;
    end else begin
      active <= 1'b1;
      if (s_beat.tvalid && s_beat.tready) begin
        input_open <= !s_beat.tlast && (input_open || in_beat.user.sof);
      end
    end
  end

  mcx_reg_slice #(
      .WIDTH($bits(beat_t))
  ) u_in_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s_beat.tvalid && in_allowed),
      .in_ready(in_slice_ready),
      .in_data(in_beat),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data(head)
  );

  // Frame tracking
  logic                                         in_frame;
  logic          [BEAT_INDEX_W-1:0]             beat_count;
  ingress_user_t                                frame_user;
  logic                                         launched;
  logic                                         keep_bad;
  logic          [WINDOW_BEATS-1:0][DATA_W-1:0] window_beats;
  logic          [   OwedWidth-1:0]             owed;
  logic                                         out_slice_ready;

  logic                                         abort_pending;
  logic                                         frame_beat;
  logic                                         ends;
  logic                                         go;
  logic                                         accept;
  logic                                         abort;
  logic                                         end_event;
  logic          [BEAT_INDEX_W-1:0]             index;
  logic                                         in_window;
  logic                                         launch;
  logic                                         launched_next;
  logic                                         keep_bad_next;
  logic                                         keep_packed;
  logic          [             6:0]             keep_count;
  logic          [ FRAME_LEN_W-1:0]             frame_len;
  ingress_user_t                                current_user;
  logic          [      DATA_W-1:0]             keep_mask;
  logic          [      DATA_W-1:0]             masked_data;
  window_t                                      launch_window;

  // A sof inside an open frame closes that frame in a cycle of its own
  assign abort_pending = head_valid && head.user.sof && in_frame;
  assign frame_beat = head_valid && !abort_pending && (in_frame || head.user.sof);
  assign ends = abort_pending || (frame_beat && head.last);
  assign go = out_slice_ready && (!ends || owed < OwedWidth'(RESULT_DEPTH));
  assign head_ready = go && !abort_pending;
  assign accept = go && frame_beat;
  assign abort = go && abort_pending;
  assign end_event = go && ends;

  // Beat position and window launch
  assign index = head.user.sof ? '0 : beat_count;
  assign in_window = index < BEAT_INDEX_W'(WINDOW_BEATS);
  assign launch = accept && in_window && (index == BEAT_INDEX_W'(WINDOW_BEATS - 1) || head.last);
  assign launched_next = abort ? launched : (!head.user.sof && launched) || launch;
  assign current_user = head.user.sof ? head.user : frame_user;

  for (genvar lane = 0; lane < KEEP_W; lane++) begin : g_keep_mask
    assign keep_mask[8*lane+:8] = {8{head.keep[lane]}};
  end
  assign masked_data = head.data & keep_mask;

  // Last beat length and packing
  assign keep_packed = head.keep[0] && (head.keep & (head.keep + 1'b1)) == '0;
  assign keep_count = 7'($countones(head.keep));
  assign keep_bad_next = abort ? keep_bad :
      (!head.user.sof && keep_bad) || (head.last ? !keep_packed : head.keep != '1);
  assign frame_len = abort ? FRAME_LEN_W'({beat_count, 6'b000000}) :
      FRAME_LEN_W'({index, 6'b000000}) + FRAME_LEN_W'(keep_count);

  always_comb begin
    for (int beat = 0; beat < WINDOW_BEATS; beat++) begin
      if (BEAT_INDEX_W'(beat) < index) begin
        launch_window[BEAT_BYTES*beat+:BEAT_BYTES] = window_beats[beat];
      end else if (BEAT_INDEX_W'(beat) == index) begin
        launch_window[BEAT_BYTES*beat+:BEAT_BYTES] = masked_data;
      end else begin
        launch_window[BEAT_BYTES*beat+:BEAT_BYTES] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame   <= 1'b0;
      beat_count <= '0;
      launched   <= 1'b0;
      keep_bad   <= 1'b0;
      frame_user <= '0;
    end else if (abort) begin
      in_frame <= 1'b0;
    end else if (accept) begin
      in_frame   <= !head.last;
      beat_count <= index == LastIndex ? LastIndex : index + 1'b1;
      launched   <= launched_next;
      keep_bad   <= keep_bad_next;
      if (head.user.sof) begin
        frame_user <= head.user;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept && in_window) begin
      window_beats[index[WINDOW_INDEX_W-1:0]] <= masked_data;
    end
  end

  // Beats to the writer
  beat_t out_beat;

  mcx_reg_slice #(
      .WIDTH($bits(beat_t))
  ) u_out_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(accept),
      .in_ready(out_slice_ready),
      .in_data(head),
      .out_valid(m_beat.tvalid),
      .out_ready(m_beat.tready),
      .out_data(out_beat)
  );

  assign m_beat.tdata = out_beat.data;
  assign m_beat.tkeep = out_beat.keep;
  assign m_beat.tlast = out_beat.last;
  assign m_beat.tuser = m_beat.USER_W'(out_beat.user);

  // Header pipeline
  logic        l3_valid;
  ip_end_t     l3_ip_end;
  logic        hdr_valid;
  hdr_result_t hdr_result;

  mcx_parse_hdr u_hdr (
      .clk(clk),
      .rst_n(rst_n),
      .launch_valid(launch),
      .launch_dir(current_user.dir),
      .launch_window(launch_window),
      .l3_valid(l3_valid),
      .l3_ip_end(l3_ip_end),
      .result_valid(hdr_valid),
      .result(hdr_result)
  );

  // Tail beats past the window, summed up to the IP end
  logic                          tag_valid;
  beat_tag_t                     tag;
  logic        [FRAME_LEN_W-1:0] tag_frame_len;
  logic        [     DATA_W-1:0] tag_data;
  ip_end_t                       frame_ip_end;
  ip_end_t                       ip_end_now;
  logic                          end_beyond;
  logic                          end_within;
  logic                          sum_valid;
  beat_tag_t                     sum_tag;
  logic        [FRAME_LEN_W-1:0] sum_frame_len;
  beat_words_t                   sum_words;
  logic                          acc_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The beat index is spent before the sum
  beat_tag_t                     acc_tag;
  // verilator lint_on UNUSEDSIGNAL
  logic        [FRAME_LEN_W-1:0] acc_frame_len;
  logic        [ BEAT_SUM_W-1:0] beat_sum;
  logic        [ TAIL_SUM_W-1:0] tail_sum;
  logic        [ TAIL_SUM_W-1:0] tail_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid  <= 1'b0;
      sum_valid  <= 1'b0;
    end else begin
      tag_valid  <= accept || abort;
      sum_valid  <= tag_valid;
    end
  end

  always_ff @(posedge clk) begin
    tag <= '{
        tail: accept && !in_window,
        first: accept && head.user.sof,
        last: end_event,
        aborted: abort,
        launched: launched_next,
        keep_bad: keep_bad_next,
        mac_error: abort ? frame_user.error : current_user.error || (head.last && head.user.error),
        index: abort ? beat_count : index,
        user: abort ? frame_user : current_user
    };
    tag_frame_len <= frame_len;
    tag_data <= head.data;
  end

  // The frame's IP end comes from its own header, which is decoded by the time its fifth beat
  // gets here
  always_ff @(posedge clk) begin
    if (l3_valid) begin
      frame_ip_end <= l3_ip_end;
    end
  end

  assign ip_end_now = l3_valid ? l3_ip_end : frame_ip_end;

  // Keep the bytes before the IP end, comparing the beat index once and the byte offset per byte
  assign end_beyond = ip_end_now[IP_END_W-1:6] > (IP_END_W - 6)'(tag.index);
  assign end_within = ip_end_now[IP_END_W-1:6] == (IP_END_W - 6)'(tag.index);

  always_ff @(posedge clk) begin
    for (int word = 0; word < BEAT_WORDS; word++) begin
      sum_words[word] <= {
        end_beyond || (end_within && ip_end_now[5:0] > 6'(2 * word)) ?
            tag_data[16*word+:8] : 8'h00,
        end_beyond || (end_within && ip_end_now[5:0] > 6'(2 * word + 1)) ?
            tag_data[16*word+8+:8] : 8'h00
      };
    end
    sum_tag <= tag;
    sum_frame_len <= tag_frame_len;
  end

  // The last level of the beat sum is added in the accumulator stage
  mcx_parse_sum #(
      .WORDS(BEAT_WORDS),
      .LEVELS_PER_STAGE(SUM_LEVELS_PER_STAGE),
      .REGISTER_LAST(1'b0)
  ) u_beat_sum (
      .clk  (clk),
      .words(sum_words),
      .sum  (beat_sum)
  );

  mcx_parse_delay #(
      .WIDTH(1),
      .DEPTH(BeatSumLatency),
      .RESETTABLE(1'b1)
  ) u_acc_valid (
      .clk(clk),
      .rst_n(rst_n),
      .in_data(sum_valid),
      .out_data(acc_valid)
  );

  mcx_parse_delay #(
      .WIDTH($bits(beat_tag_t) + FRAME_LEN_W),
      .DEPTH(BeatSumLatency)
  ) u_acc_tag (
      .clk(clk),
      .rst_n(rst_n),
      .in_data({sum_tag, sum_frame_len}),
      .out_data({acc_tag, acc_frame_len})
  );

  logic [TAIL_SUM_W-1:0] tail_base;
  logic [TAIL_SUM_W-1:0] tail_beat;
  logic [TAIL_SUM_W-1:0] stored_udp_total;
  logic [TAIL_SUM_W-1:0] bypass_udp_total;

  assign tail_base = acc_tag.first ? '0 : tail_sum;
  assign tail_beat = acc_tag.tail ? TAIL_SUM_W'(beat_sum) : '0;
  assign tail_next = tail_base + tail_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_sum <= '0;
    end else if (acc_valid) begin
      tail_sum <= tail_next;
    end
  end

  // Frame ends and header results wait for each other
  logic                                  end_push;
  frame_end_t                            end_record;
  logic                                  end_stored;
  frame_end_t                            end_stored_head;
  logic                                  end_valid;
  frame_end_t                            end_head;
  logic                                  hdr_head_valid;
  hdr_result_t                           hdr_head;
  logic                                  pair_ready;
  // verilator lint_off UNUSEDSIGNAL
  // The queue's own valid repeats end_stored
  logic                                  end_queued;
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker, which proves the queues never overflow
  logic                                  end_ready;
  logic                                  hdr_ready;
  logic                                  result_ready;
  logic        [$clog2(END_DEPTH+1)-1:0] end_count;
  logic        [$clog2(HDR_DEPTH+1)-1:0] hdr_count;
  logic        [          OwedWidth-1:0] result_count;
  // verilator lint_on UNUSEDSIGNAL

  assign end_push = acc_valid && acc_tag.last;
  assign end_record = '{
          tail_sum: tail_next,
          frame_len: acc_frame_len,
          aborted: acc_tag.aborted,
          launched: acc_tag.launched,
          keep_bad: acc_tag.keep_bad,
          mac_error: acc_tag.mac_error,
          user: acc_tag.user
      };

  // A frame end meets its header result in the cycle it is made while the queue is empty
  logic end_store;
  logic end_take;

  assign end_valid = end_stored || end_push;
  assign end_head  = end_stored ? end_stored_head : end_record;
  assign end_store = end_push && (end_stored || !pair_ready);
  assign end_take  = end_stored && pair_ready;

  // Keep the queue's occupancy in a flop of its own, because the bypass select feeds the
  // checksum total
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_stored <= 1'b0;
    end else begin
      end_stored <= end_store || (end_stored && !(end_take && end_count == $bits(end_count)'(1)));
    end
  end

  mcx_fifo #(
      .WIDTH($bits(frame_end_t)),
      .DEPTH(END_DEPTH)
  ) u_end_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(end_store),
      .in_ready(end_ready),
      .in_data(end_record),
      .out_valid(end_queued),
      .out_ready(end_take),
      .out_data(end_stored_head),
      .count(end_count)
  );

  mcx_fifo #(
      .WIDTH($bits(hdr_result_t)),
      .DEPTH(HDR_DEPTH)
  ) u_hdr_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(hdr_valid),
      .in_ready(hdr_ready),
      .in_data(hdr_result),
      .out_valid(hdr_head_valid),
      .out_ready(pair_ready && end_head.launched),
      .out_data(hdr_head),
      .count(hdr_count)
  );

  assign pair_ready = end_valid && (!end_head.launched || hdr_head_valid);

  // Length checks and checksum total
  // verilator lint_off UNUSEDSIGNAL
  // The launch flag is spent when the pair is taken, and both sums are added before the select
  frame_end_t           check_end;
  hdr_result_t          check_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic                 length_bad;
  parse_result_t        check_fields;
  logic                 final_valid;
  logic                 final_mac_error;
  logic                 final_malformed;
  logic                 final_window;
  logic                 final_ipv4_bad;
  logic                 final_udp_check;
  logic                 final_udp_zero;
  logic          [31:0] final_udp_total;
  parse_out_t           final_out;
  parse_out_t           parse_out;
  logic                 udp_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_valid <= 1'b0;
    end else begin
      final_valid <= pair_ready;
    end
  end

  assign check_end = end_head;
  assign check_hdr = end_head.launched ? hdr_head : '0;

  // Add both totals and select late, because the queue state reaches the total last. The header
  // sum is not gated by the launch flag, because the total is read only with a checksum to check.
  assign stored_udp_total = 32'(hdr_head.header_sum) + end_stored_head.tail_sum;
  assign bypass_udp_total = 32'(hdr_head.header_sum) + tail_base + tail_beat;

  assign length_bad = check_hdr.fields.l3 == L3_NONE ?
      check_end.frame_len < FRAME_LEN_W'(check_hdr.hdr_end) :
      IP_END_W'(check_end.frame_len) < check_hdr.ip_end ||
      IP_END_W'(check_hdr.hdr_end) > check_hdr.ip_end;

  // Report where the IP packet ends, or the frame end for other frames
  always_comb begin
    check_fields = check_hdr.fields;
    check_fields.ip_end = check_hdr.fields.l3 == L3_NONE ? pkt_len_t'(check_end.frame_len) :
        pkt_len_t'(check_hdr.ip_end);
  end

  always_ff @(posedge clk) begin
    final_mac_error <= check_end.mac_error;
    final_malformed <= check_end.aborted || check_end.keep_bad || check_hdr.malformed ||
        length_bad || check_end.frame_len > FRAME_LEN_W'(MAX_FRAME_BYTES);
    final_window <= check_hdr.hdr_end > pos_t'(WINDOW_BYTES);
    final_ipv4_bad <= check_hdr.ipv4_bad;
    final_udp_check <= check_hdr.udp_check;
    final_udp_zero <= check_hdr.udp_zero;
    final_udp_total <= end_stored ? stored_udp_total : bypass_udp_total;
    final_out.result <= check_fields;
    final_out.user <= check_end.user;
  end

  // Pick the first ingress reason in table order
  assign udp_bad = final_udp_check && (final_udp_zero || !sum_is_ones(final_udp_total));

  always_comb begin
    parse_out = final_out;
    parse_out.user.error = final_mac_error;
    if (final_mac_error) begin
      parse_out.result.reason = INGRESS_MAC_ERROR;
    end else if (final_malformed) begin
      parse_out.result.reason = INGRESS_MALFORMED;
    end else if (final_window) begin
      parse_out.result.reason = INGRESS_WINDOW;
    end else if (final_ipv4_bad) begin
      parse_out.result.reason = INGRESS_IPV4_CSUM;
    end else if (udp_bad) begin
      parse_out.result.reason = INGRESS_UDP_CSUM;
    end else begin
      parse_out.result.reason = INGRESS_OK;
    end
  end

  // Results, with room reserved for every frame already ended
  parse_out_t result_head;

  mcx_fifo_ram #(
      .WIDTH ($bits(parse_out_t)),
      .DEPTH (RESULT_DEPTH),
      .BYPASS(1'b1)
  ) u_result_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(final_valid),
      .in_ready(result_ready),
      .in_data(parse_out),
      .out_valid(m_parse.valid),
      .out_ready(m_parse.ready),
      .out_data(result_head),
      .count(result_count)
  );

  assign m_parse.result = result_head.result;
  assign m_parse.user   = result_head.user;

  logic result_pop;

  assign result_pop = m_parse.valid && m_parse.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      owed <= owed + OwedWidth'(end_event) - OwedWidth'(result_pop);
    end
  end

endmodule
