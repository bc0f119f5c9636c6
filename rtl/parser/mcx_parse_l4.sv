// Upper-layer and ESP header decode

module mcx_parse_l4
  import mcx_pkg::*;
  import mcx_parse_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    input  hdr_state_t                           in_state,
    input  window_t                              in_window,
    output logic        [WINDOW_WORDS-1:0][15:0] window_words,
    output logic        [PSEUDO_WORDS-1:0][15:0] pseudo_words,
    output logic        [ ROUTE_WORDS-1:0][15:0] route_words,
    output logic                                 out_valid,
    output hdr_result_t                          out_result
);

  localparam int unsigned L4Words = L4_BYTES / 2;

  logic                           l4_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The walk bookkeeping ends here
  hdr_state_t                     l4_state;
  // verilator lint_on UNUSEDSIGNAL
  logic       [L4Words-1:0][15:0] l4_words;
  logic       [        7:0][15:0] final_words;

  // Extension header still open after the last step
  logic                           chain_too_long;
  hdr_state_t                     state;

  assign chain_too_long = !in_state.chain_done &&
      (in_state.chain_nh == PROTO_HOP_BY_HOP || in_state.chain_nh == PROTO_ROUTING ||
       in_state.chain_nh == PROTO_FRAGMENT || in_state.chain_nh == PROTO_DEST_OPTS);

  always_comb begin
    state = in_state;
    state.malformed = in_state.malformed || chain_too_long;
  end

  // Sum the datagram bytes that lie in the window
  for (genvar index = 0; index < WINDOW_WORDS; index++) begin : g_window_word
    logic from_l4;
    logic high_in_ip;
    logic low_in_ip;

    assign from_l4 = pos_t'(2 * index) >= in_state.chain_off;
    assign high_in_ip = ip_end_t'(2 * index) < in_state.ip_end;
    assign low_in_ip = ip_end_t'(2 * index + 1) < in_state.ip_end;
    assign window_words[index] = {
      from_l4 && high_in_ip ? in_window[2*index] : 8'h00,
      from_l4 && low_in_ip ? in_window[2*index+1] : 8'h00
    };
  end

  // Extract the upper-layer header bytes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      l4_valid <= 1'b0;
    end else begin
      l4_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    l4_state <= state;
    for (int index = 0; index < L4Words; index++) begin
      l4_words[index] <= window_word(in_window, in_state.chain_off + pos_t'(2 * index));
    end
    for (int index = 0; index < 8; index++) begin
      final_words[index] <= window_word(in_window, in_state.route_off + pos_t'(2 * index));
    end
  end

  // Classify the upper layer
  logic                 ip;
  logic                 inbound;
  logic                 parse_l4;
  logic          [ 7:0] proto;
  pos_t                 l4_off;
  logic                 has_ports;
  logic                 udp;
  logic          [15:0] udp_len;
  logic          [15:0] udp_csum;
  logic                 natt;
  logic                 keepalive;
  logic                 marker;
  logic                 ike;
  logic                 esp_in_udp;
  logic                 esp;
  pos_t                 esp_off;
  pos_t                 l4_end;
  logic                 udp_len_bad;
  parse_result_t        fields;
  hdr_result_t          result;

  assign ip = l4_state.l3 != L3_NONE;
  assign inbound = l4_state.dir == DIR_IN;
  assign parse_l4 = ip && !l4_state.fragment;
  assign proto = l4_state.chain_nh;
  assign l4_off = l4_state.chain_off;
  assign has_ports = parse_l4 && (proto == PROTO_TCP || proto == PROTO_UDP || proto == PROTO_SCTP);
  assign udp = parse_l4 && proto == PROTO_UDP;
  assign udp_len = l4_words[2];
  assign udp_csum = l4_words[3];
  assign natt = inbound && udp && l4_words[1] == 16'(NATT_PORT);
  assign keepalive = natt && udp_len == 16'd9 && l4_words[4][15:8] == NAT_KEEPALIVE;
  assign marker = natt && udp_len >= 16'd12 && {l4_words[4], l4_words[5]} == '0;
  assign ike = keepalive || marker;
  assign esp_in_udp = natt && !ike;
  assign esp = esp_in_udp || (inbound && parse_l4 && proto == PROTO_ESP);
  assign esp_off = esp_in_udp ? l4_off + pos_t'(UDP_HDR_BYTES) : l4_off;

  always_comb begin
    if (esp) begin
      l4_end = esp_off + pos_t'(ESP_HDR_BYTES + IV_BYTES);
    end else if (marker) begin
      l4_end = l4_off + pos_t'(UDP_HDR_BYTES + 4);
    end else if (keepalive) begin
      l4_end = l4_off + pos_t'(UDP_HDR_BYTES + 1);
    end else if (inbound && udp) begin
      l4_end = l4_off + pos_t'(UDP_HDR_BYTES);
    end else if (has_ports) begin
      l4_end = l4_off + pos_t'(4);
    end else begin
      l4_end = l4_off;
    end
  end

  // UDP length checks only apply once the UDP header is known to be in the window
  assign udp_len_bad = inbound && udp &&
      l4_off + pos_t'(UDP_HDR_BYTES) <= pos_t'(WINDOW_BYTES) &&
      (udp_len < 16'(UDP_HDR_BYTES) || ip_end_t'(l4_off) + ip_end_t'(udp_len) != l4_state.ip_end);

  // Build the result fields
  always_comb begin
    fields = '0;
    fields.reason = INGRESS_OK;
    fields.vlan_count = l4_state.vlan_count;
    fields.l3 = l4_state.l3;
    fields.l3_offset = offset_t'(l4_state.l3_off);
    fields.payload_offset = inbound && esp ?
        offset_t'(esp_off + pos_t'(ESP_HDR_BYTES + IV_BYTES)) : offset_t'(l4_state.l3_off);
    fields.udp_encap = esp_in_udp;
    fields.ike = ike;
    fields.esp = esp;
    if (ip) begin
      fields.l4_offset = offset_t'(l4_off);
      fields.insert_offset = offset_t'(inbound ? l4_off : l4_state.insert_off);
      fields.next_header_offset = offset_t'(inbound ? l4_state.chain_nh_off :
                                            l4_state.insert_nh_off);
      fields.l4_proto = proto;
      fields.src_addr = l4_state.src_addr;
      fields.dst_addr = l4_state.dst_addr;
      fields.dscp = l4_state.dscp;
      fields.ecn = l4_state.ecn;
      fields.ttl = l4_state.ttl;
      fields.fragment = l4_state.fragment;
      fields.route_unread = l4_state.route_unread;
    end
    if (has_ports) begin
      fields.src_port = l4_words[0];
      fields.dst_port = l4_words[1];
    end
    if (esp) begin
      fields.esp_offset = offset_t'(esp_off);
      fields.spi = esp_in_udp ? {l4_words[4], l4_words[5]} : {l4_words[0], l4_words[1]};
      fields.seq_low = esp_in_udp ? {l4_words[6], l4_words[7]} : {l4_words[2], l4_words[3]};
      fields.iv = esp_in_udp ? {l4_words[8], l4_words[9], l4_words[10], l4_words[11]} :
          {l4_words[4], l4_words[5], l4_words[6], l4_words[7]};
    end
  end

  always_comb begin
    result = '0;
    result.fields = fields;
    result.malformed = l4_state.malformed || udp_len_bad;
    result.hdr_end = l4_end > l4_state.hdr_end ? l4_end : l4_state.hdr_end;
    result.ip_end = l4_state.ip_end;
    result.udp_check = inbound && udp && (l4_state.l3 == L3_IPV6 || udp_csum != '0);
    result.udp_zero = l4_state.l3 == L3_IPV6 && udp_csum == '0;
  end

  // Pseudo-header words
  always_comb begin
    pseudo_words = '0;
    if (l4_state.l3 == L3_IPV6) begin
      for (int index = 0; index < 8; index++) begin
        pseudo_words[index]   = l4_state.src_addr[16*(7-index)+:16];
        pseudo_words[8+index] = l4_state.dst_addr[16*(7-index)+:16];
      end
    end else begin
      pseudo_words[0] = l4_state.src_addr[127:112];
      pseudo_words[1] = l4_state.src_addr[111:96];
      pseudo_words[2] = l4_state.dst_addr[127:112];
      pseudo_words[3] = l4_state.dst_addr[111:96];
    end
    pseudo_words[16] = udp_len;
    pseudo_words[17] = 16'(PROTO_UDP);
  end

  // Final destination words and the complement of the header's own destination
  always_comb begin
    route_words = '0;
    if (l4_state.route_read) begin
      for (int index = 0; index < 8; index++) begin
        route_words[index]   = final_words[index];
        route_words[8+index] = ~l4_state.dst_addr[16*(7-index)+:16];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= l4_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_result <= result;
  end

endmodule
