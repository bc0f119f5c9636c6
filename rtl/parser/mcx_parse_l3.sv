// Ethernet and IP header decode

module mcx_parse_l3
  import mcx_pkg::*;
  import mcx_parse_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  in_valid,
    input  dir_e                                  in_dir,
    input  window_t                               in_window,
    output logic                                  ip_end_valid,
    output ip_end_t                               ip_end,
    output logic                                  out_valid,
    output hdr_state_t                            out_state,
    output window_t                               out_window,
    output logic       [IPV4_HDR_WORDS-1:0][15:0] ipv4_words
);

  typedef logic [L3_HDR_BYTES-1:0][7:0] l3_hdr_t;

  // Put the first address byte on top
  function automatic ip_addr_t network_order(input logic [15:0][7:0] bytes);
    ip_addr_t address;
    for (int index = 0; index < 16; index++) begin
      address[8*(15-index)+:8] = bytes[index];
    end
    return address;
  endfunction

  logic          link_valid;
  dir_e          link_dir;
  window_t       link_window;
  logic          net_valid;
  dir_e          net_dir;
  window_t       net_window;
  logic    [1:0] net_vlan_count;
  l3_e           net_l3;
  pos_t          net_l3_off;
  l3_hdr_t       net_hdr;

  // Launch register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_valid <= 1'b0;
    end else begin
      link_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    link_dir    <= in_dir;
    link_window <= in_window;
  end

  // Decode VLAN tags and the EtherType
  logic    [15:0] type_at_12;
  logic    [15:0] type_at_16;
  logic    [15:0] type_at_20;
  logic           outer_tag;
  logic           inner_tag;
  logic    [15:0] ethertype;
  logic    [ 1:0] vlan_count;
  l3_e            l3_kind;
  pos_t           l3_off;
  l3_hdr_t        l3_hdr;

  assign type_at_12 = {link_window[12], link_window[13]};
  assign type_at_16 = {link_window[16], link_window[17]};
  assign type_at_20 = {link_window[20], link_window[21]};
  assign outer_tag  = type_at_12 == TPID_CTAG || type_at_12 == TPID_STAG;
  assign inner_tag  = outer_tag && (type_at_16 == TPID_CTAG || type_at_16 == TPID_STAG);

  always_comb begin
    if (inner_tag) begin
      vlan_count = 2'd2;
      ethertype  = type_at_20;
      l3_off     = pos_t'(22);
    end else if (outer_tag) begin
      vlan_count = 2'd1;
      ethertype  = type_at_16;
      l3_off     = pos_t'(18);
    end else begin
      vlan_count = 2'd0;
      ethertype  = type_at_12;
      l3_off     = pos_t'(14);
    end

    case (ethertype)
      ETHERTYPE_IPV4: l3_kind = L3_IPV4;
      ETHERTYPE_IPV6: l3_kind = L3_IPV6;
      default: l3_kind = L3_NONE;
    endcase
  end

  // Select the IP header at one of three positions
  for (genvar index = 0; index < L3_HDR_BYTES; index++) begin : g_l3_byte
    always_comb begin
      if (inner_tag) begin
        l3_hdr[index] = link_window[22+index];
      end else if (outer_tag) begin
        l3_hdr[index] = link_window[18+index];
      end else begin
        l3_hdr[index] = link_window[14+index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      net_valid <= 1'b0;
    end else begin
      net_valid <= link_valid;
    end
  end

  always_ff @(posedge clk) begin
    net_dir        <= link_dir;
    net_window     <= link_window;
    net_vlan_count <= vlan_count;
    net_l3         <= l3_kind;
    net_l3_off     <= l3_off;
    net_hdr        <= l3_hdr;
  end

  // Decode the IP header
  logic       [ 3:0] version;
  logic       [ 3:0] ihl;
  pos_t              ipv4_hdr_len;
  logic       [15:0] ipv4_total_len;
  logic              ipv4_fragment;
  logic       [15:0] ipv6_payload_len;
  logic       [ 5:0] ipv6_dscp;
  logic       [ 1:0] ipv6_ecn;
  hdr_state_t        state;

  assign version = net_hdr[0][7:4];
  assign ihl = net_hdr[0][3:0];
  assign ipv4_hdr_len = pos_t'({ihl, 2'b00});
  assign ipv4_total_len = {net_hdr[2], net_hdr[3]};
  assign ipv4_fragment = net_hdr[6][5] || {net_hdr[6][4:0], net_hdr[7]} != '0;
  assign ipv6_payload_len = {net_hdr[4], net_hdr[5]};
  assign ipv6_dscp = {net_hdr[0][3:0], net_hdr[1][7:6]};
  assign ipv6_ecn = net_hdr[1][5:4];

  always_comb begin
    state = '0;
    state.dir = net_dir;
    state.vlan_count = net_vlan_count;
    state.l3 = net_l3;
    state.l3_off = net_l3_off;
    state.hdr_end = net_l3_off;
    state.chain_off = net_l3_off;
    state.chain_done = 1'b1;

    case (net_l3)
      L3_IPV4: begin
        state.malformed = version != 4'd4 || ihl < 4'd5;
        state.ip_end = ip_end_t'(net_l3_off) + ip_end_t'(ipv4_total_len);
        state.hdr_end = net_l3_off + ipv4_hdr_len;
        state.chain_off = net_l3_off + ipv4_hdr_len;
        state.chain_nh = net_hdr[9];
        state.chain_nh_off = net_l3_off + pos_t'(9);
        state.fragment = ipv4_fragment;
        state.src_addr = {net_hdr[12], net_hdr[13], net_hdr[14], net_hdr[15], 96'h0};
        state.dst_addr = {net_hdr[16], net_hdr[17], net_hdr[18], net_hdr[19], 96'h0};
        state.dscp = net_hdr[1][7:2];
        state.ecn = net_hdr[1][1:0];
        state.ttl = net_hdr[8];
      end
      L3_IPV6: begin
        state.malformed = version != 4'd6;
        state.ip_end = ip_end_t'(net_l3_off) + ip_end_t'(40) + ip_end_t'(ipv6_payload_len);
        state.hdr_end = net_l3_off + pos_t'(40);
        state.chain_off = net_l3_off + pos_t'(40);
        state.chain_nh = net_hdr[6];
        state.chain_nh_off = net_l3_off + pos_t'(6);
        state.chain_done = 1'b0;
        state.src_addr = network_order(net_hdr[23:8]);
        state.dst_addr = network_order(net_hdr[39:24]);
        state.dscp = ipv6_dscp;
        state.ecn = ipv6_ecn;
        state.ttl = net_hdr[7];
      end
      default: begin
      end
    endcase

    state.insert_off = state.chain_off;
    state.insert_nh_off = state.chain_nh_off;
  end

  // Give the IP end a cycle ahead of the state, for the tail beats that follow the window
  assign ip_end_valid = net_valid;
  assign ip_end = state.ip_end;


  // IPv4 header words under IHL
  for (genvar index = 0; index < IPV4_HDR_WORDS; index++) begin : g_ipv4_word
    assign ipv4_words[index] = (net_l3 == L3_IPV4 && index < 2 * ihl) ?
        {net_hdr[2*index], net_hdr[2*index+1]} : 16'h0000;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= net_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_state  <= state;
    out_window <= net_window;
  end

endmodule
