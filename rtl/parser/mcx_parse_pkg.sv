// Parser internal types

// verilator lint_off UNUSEDPARAM
// The classifier shares this file list and uses none of these constants
package mcx_parse_pkg;

  import mcx_pkg::*;

  // Parse window
  localparam int unsigned WINDOW_BYTES = PARSE_WINDOW_BYTES;
  localparam int unsigned WINDOW_WORDS = WINDOW_BYTES / 2;
  localparam int unsigned WINDOW_BEATS = WINDOW_BYTES / BEAT_BYTES;
  localparam int unsigned BEAT_WORDS = BEAT_BYTES / 2;
  localparam int unsigned BEAT_INDEX_W = 8;
  localparam int unsigned WINDOW_INDEX_W = $clog2(WINDOW_BEATS);

  // Byte positions reach past the window when an extension header runs over it
  localparam int unsigned POS_W = 12;
  localparam int unsigned IP_END_W = 17;
  localparam int unsigned FRAME_LEN_W = PKT_LEN_W + 1;

  // Header walk
  localparam int unsigned EXT_STAGES = 5;
  localparam int unsigned L3_HDR_BYTES = 60;
  localparam int unsigned L4_BYTES = 24;
  localparam int unsigned PSEUDO_WORDS = 18;
  localparam int unsigned ROUTE_WORDS = 16;
  localparam int unsigned IPV4_HDR_WORDS = L3_HDR_BYTES / 2;

  // Adder trees take two levels per stage
  localparam int unsigned SUM_LEVELS_PER_STAGE = 2;
  localparam int unsigned WINDOW_SUM_W = 16 + $clog2(WINDOW_WORDS);
  localparam int unsigned PSEUDO_SUM_W = 16 + $clog2(PSEUDO_WORDS);
  localparam int unsigned ROUTE_SUM_W = 16 + $clog2(ROUTE_WORDS);
  localparam int unsigned BEAT_SUM_W = 16 + $clog2(BEAT_WORDS);
  localparam int unsigned HEADER_SUM_W = WINDOW_SUM_W + 1;
  localparam int unsigned TAIL_SUM_W = 32;

  // Protocol numbers and ports
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_IPV6 = 16'h86dd;
  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88a8;
  localparam logic [7:0] PROTO_HOP_BY_HOP = 8'd0;
  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] PROTO_UDP = 8'd17;
  localparam logic [7:0] PROTO_ROUTING = 8'd43;
  localparam logic [7:0] PROTO_FRAGMENT = 8'd44;
  localparam logic [7:0] PROTO_ESP = 8'd50;
  localparam logic [7:0] PROTO_DEST_OPTS = 8'd60;
  localparam logic [7:0] PROTO_SCTP = 8'd132;
  localparam logic [7:0] NAT_KEEPALIVE = 8'hff;

  // Routing header types whose final destination the parser reads
  localparam logic [7:0] ROUTE_SOURCE = 8'd0;
  localparam logic [7:0] ROUTE_HOME = 8'd2;
  localparam logic [7:0] ROUTE_SEGMENT = 8'd4;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [IP_END_W-1:0] ip_end_t;
  typedef logic [WINDOW_BYTES-1:0][7:0] window_t;
  typedef logic [BEAT_WORDS-1:0][15:0] beat_words_t;

  // Header state carried through the walk
  typedef struct packed {
    dir_e       dir;
    logic [1:0] vlan_count;
    l3_e        l3;
    pos_t       l3_off;
    ip_end_t    ip_end;
    pos_t       hdr_end;
    pos_t       chain_off;
    logic [7:0] chain_nh;
    pos_t       chain_nh_off;
    logic       chain_done;
    pos_t       insert_off;
    pos_t       insert_nh_off;
    logic       fragment;
    logic       route_read;
    logic       route_unread;
    pos_t       route_off;
    logic       malformed;
    ip_addr_t   src_addr;
    ip_addr_t   dst_addr;
    logic [5:0] dscp;
    logic [1:0] ecn;
    logic [7:0] ttl;
  } hdr_state_t;

  // Header result, joined with the frame end
  typedef struct packed {
    parse_result_t           fields;
    logic                    malformed;
    pos_t                    hdr_end;
    ip_end_t                 ip_end;
    logic                    ipv4_bad;
    logic                    udp_check;
    logic                    udp_zero;
    logic [HEADER_SUM_W-1:0] header_sum;
  } hdr_result_t;

  // Frame end record
  typedef struct packed {
    logic [TAIL_SUM_W-1:0]  tail_sum;
    logic [FRAME_LEN_W-1:0] frame_len;
    logic                   aborted;
    logic                   launched;
    logic                   keep_bad;
    logic                   mac_error;
    ingress_user_t          user;
  } frame_end_t;

  // Beat tag through the tail sum
  typedef struct packed {
    logic                    tail;
    logic                    first;
    logic                    last;
    logic                    aborted;
    logic                    launched;
    logic                    keep_bad;
    logic                    mac_error;
    logic [BEAT_INDEX_W-1:0] index;
    ingress_user_t           user;
  } beat_tag_t;

  // Adder tree stages for a word count
  function automatic int unsigned sum_latency(int unsigned words);
    int unsigned levels;
    levels = $clog2(words);
    return (levels + SUM_LEVELS_PER_STAGE - 1) / SUM_LEVELS_PER_STAGE;
  endfunction

  // Adder tree stages when the levels past the last full stage are left to the reader
  function automatic int unsigned sum_latency_open(int unsigned words);
    return $clog2(words) / SUM_LEVELS_PER_STAGE;
  endfunction

  // Fold a wide ones-complement sum and test for all ones
  function automatic logic sum_is_ones(input logic [31:0] sum);
    logic [16:0] first_fold;
    logic [15:0] second_fold;
    first_fold  = {1'b0, sum[15:0]} + {1'b0, sum[31:16]};
    second_fold = first_fold[15:0] + 16'(first_fold[16]);
    return second_fold == 16'hffff;
  endfunction

  // Big-endian word of the window at an even position, zero past its end
  function automatic logic [15:0] window_word(input window_t window, input pos_t byte_pos);
    logic [15:0] word;
    word = '0;
    if (byte_pos < pos_t'(WINDOW_BYTES)) begin
      word = {window[{byte_pos[7:1], 1'b0}], window[{byte_pos[7:1], 1'b1}]};
    end
    return word;
  endfunction

endpackage
// verilator lint_on UNUSEDPARAM
