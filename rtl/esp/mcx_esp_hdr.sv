// ESP header builder

module mcx_esp_hdr
  import mcx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic advance,

    // The builder reads only the configuration half of the context
    // verilator lint_off UNUSEDSIGNAL
    input  logic        in_valid,
    input  crypto_ctx_t in_ctx,
    input  pkt_desc_t   in_desc,
    // verilator lint_on UNUSEDSIGNAL
    input  seq_t        in_seq,
    output logic        out_valid,
    output lane_job_t   out_job
);

  localparam int unsigned SUM_W = 24;
  localparam int unsigned IPV4_HDR_BYTES = 20;
  localparam int unsigned IPV6_HDR_BYTES = 40;
  localparam int unsigned ETHERTYPE_BYTES = 2;
  localparam int unsigned PROTO_ESP = 50;
  localparam int unsigned PROTO_UDP = 17;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_IPV6 = 16'h86dd;
  localparam int unsigned ESP_OVERHEAD = ESP_HDR_BYTES + IV_BYTES + ESP_TRAILER_BYTES + ICV_BYTES;

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [HDR_TEMPLATE_BYTES*8-1:0] template_t;

  typedef struct packed {
    dir_e                    dir;
    mode_e                   mode;
    logic                    gmac;
    logic                    chacha;
    logic                    natt;
    logic                    esn;
    l3_e                     inner_l3;
    logic                    outer_v6;
    spi_t                    spi;
    seq_t                    seq;
    logic [95:0]             nonce;
    page_t                   head;
    logic [PAGE_COUNT_W-1:0] pages;
    pkt_len_t                length;
    offset_t                 l3_offset;
    offset_t                 insert_offset;
    offset_t                 payload_offset;
    offset_t                 next_header_offset;
    pkt_len_t                esp_length;
    logic [7:0]              ttl;
    logic [5:0]              dscp;
    logic [1:0]              ecn;
    logic [15:0]             udp_src_port;
    logic [15:0]             udp_dst_port;
    ip_addr_t                tunnel_src;
    ip_addr_t                tunnel_dst;
  } stage_t;

  stage_t first;
  stage_t first_q;
  stage_t second;
  logic first_valid;
  logic second_valid;
  logic third_valid;
  sum_t v4_partial;
  sum_t v6_partial;
  logic [15:0] v4_checksum;
  logic [15:0] udp_seed;

  function automatic logic [15:0] fold(input sum_t value);
    logic [16:0] once;
    once = {1'b0, value[15:0]} + 17'(value[SUM_W-1:16]);
    return once[15:0] + 16'(once[16]);
  endfunction

  function automatic logic [15:0] swap16(input logic [15:0] value);
    return {value[7:0], value[15:8]};
  endfunction

  function automatic logic [31:0] swap32(input logic [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  function automatic logic [63:0] swap64(input logic [63:0] value);
    return {swap32(value[31:0]), swap32(value[63:32])};
  endfunction

  function automatic logic [127:0] swap128(input logic [127:0] value);
    return {swap64(value[63:0]), swap64(value[127:64])};
  endfunction

  // Sum sixteen-bit words as a tree
  function automatic sum_t sum_words(input logic [7:0][15:0] words);
    sum_t total;
    total = '0;
    for (int i = 0; i < 8; i++) total += sum_t'(words[i]);
    return total;
  endfunction

  // Stage 1: modes and ESP length
  always_comb begin
    pkt_len_t payload_length;
    logic [1:0] pad;
    first = '0;
    first.dir = in_ctx.cfg.dir;
    first.mode = in_ctx.cfg.mode;
    first.gmac = in_ctx.cfg.suite inside {SUITE_GMAC128, SUITE_GMAC256};
    first.chacha = in_ctx.cfg.suite == SUITE_CHACHA;
    first.natt = in_ctx.cfg.natt;
    first.esn = in_ctx.cfg.esn;
    first.inner_l3 = in_desc.l3;
    first.outer_v6 = in_ctx.cfg.mode == MODE_TUNNEL6 ||
        (in_ctx.cfg.mode == MODE_TRANSPORT && in_desc.l3 == L3_IPV6);
    first.spi = in_ctx.cfg.spi;
    first.seq = in_seq;
    first.nonce = {in_ctx.cfg.salt, in_ctx.cfg.dir == DIR_OUT ? in_seq : in_desc.iv};
    first.head = in_desc.pkt.head;
    first.pages = in_desc.pkt.pages;
    first.length = in_desc.pkt.length;
    first.l3_offset = in_desc.l3_offset;
    first.insert_offset = in_desc.insert_offset;
    first.payload_offset = in_desc.payload_offset;
    first.next_header_offset = in_desc.next_header_offset;
    first.ttl = in_ctx.cfg.ttl;
    first.dscp = in_ctx.cfg.dscp;
    first.ecn = in_desc.ecn;
    first.udp_src_port = in_ctx.cfg.udp_src_port;
    first.udp_dst_port = in_ctx.cfg.udp_dst_port;
    first.tunnel_src = in_ctx.cfg.tunnel_src;
    first.tunnel_dst = in_ctx.cfg.tunnel_dst;

    // Pad so that payload, padding and trailer fill whole words
    payload_length = in_desc.pkt.length -
        (in_ctx.cfg.mode == MODE_TRANSPORT ? pkt_len_t'(in_desc.insert_offset) :
                  pkt_len_t'(in_desc.l3_offset));
    pad = 2'd2 - payload_length[1:0];
    first.esp_length = payload_length + pkt_len_t'(pad) + pkt_len_t'(ESP_OVERHEAD);
  end

  // Address and port words, which do not depend on the lengths
  always_ff @(posedge clk) begin
    if (advance) begin
      v4_partial <= sum_words(
          {
            in_ctx.cfg.tunnel_src[127:112],
            in_ctx.cfg.tunnel_src[111:96],
            in_ctx.cfg.tunnel_dst[127:112],
            in_ctx.cfg.tunnel_dst[111:96],
            {8'h45, in_ctx.cfg.dscp, in_desc.ecn},
            16'h4000,
            {in_ctx.cfg.ttl, 8'(in_ctx.cfg.natt ? PROTO_UDP : PROTO_ESP)},
            16'h0000
          }
      );
      // Transport takes the addresses from the packet itself, which the lane adds as they pass.
      // The parser's adjustment swaps the header's destination for the routing header's final one.
      v6_partial <= (in_ctx.cfg.mode == MODE_TRANSPORT ? sum_t'(in_desc.dst_adjust) : sum_words(
          in_ctx.cfg.tunnel_src
      ) + sum_words(
          in_ctx.cfg.tunnel_dst
      )) + sum_t'(in_ctx.cfg.udp_src_port) + sum_t'(in_ctx.cfg.udp_dst_port) + sum_t'(PROTO_UDP);
      first_q <= first;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_valid  <= 1'b0;
      second_valid <= 1'b0;
      third_valid  <= 1'b0;
    end else if (advance) begin
      first_valid  <= in_valid;
      second_valid <= first_valid;
      third_valid  <= second_valid;
    end
  end

  // Stage 2: add the lengths and fold the sums
  always_ff @(posedge clk) begin
    logic [15:0] udp_length;
    logic [15:0] ip_length;
    if (advance) begin
      udp_length = 16'(first_q.esp_length) + 16'(UDP_HDR_BYTES);
      ip_length  = 16'(IPV4_HDR_BYTES) + (first_q.natt ? udp_length : 16'(first_q.esp_length));
      v4_checksum <= ~fold(v4_partial + sum_t'(ip_length));
      // UDP length counts twice, once in the pseudo-header and once in the UDP header
      udp_seed <= fold(v6_partial + sum_t'(udp_length) + sum_t'(udp_length));
      second <= first_q;
    end
  end

  // Stage 3: header template and job fields
  always_ff @(posedge clk) begin
    if (advance) begin
      out_job <= build_job(second, v4_checksum, udp_seed);
    end
  end

  assign out_valid = third_valid;

  function automatic lane_job_t build_job(input stage_t s, input logic [15:0] checksum,
                                          input logic [15:0] seed);
    lane_job_t job;
    template_t outer;
    template_t esp;
    logic [15:0] udp_length;
    logic [15:0] esp_total;
    int unsigned outer_bytes;
    int unsigned udp_bytes;
    int unsigned esp_bytes;
    logic [7:0] protocol;
    logic [7:0] traffic_class;

    job = '0;
    job.head = s.head;
    job.pages = s.pages;
    job.length = s.length;
    job.dir = s.dir;
    job.mode = s.mode;
    job.gmac = s.gmac;
    job.chacha = s.chacha;
    job.natt = s.natt;
    job.esn = s.esn;
    job.inner_l3 = s.inner_l3;
    job.nonce = s.nonce;
    job.spi = s.spi;
    job.seq = s.seq;
    job.csum_seed = seed;
    job.udp_csum_v6 = s.dir == DIR_OUT && s.natt && s.outer_v6;

    esp_total = 16'(s.esp_length);
    udp_length = esp_total + 16'(UDP_HDR_BYTES);
    protocol = 8'(s.natt ? PROTO_UDP : PROTO_ESP);
    traffic_class = {s.dscp, s.ecn};
    outer = '0;
    outer_bytes = 0;

    // Outer headers, each byte at its position in the frame
    if (s.mode == MODE_TUNNEL4) begin
      outer[15:0] = swap16(ETHERTYPE_IPV4);
      outer[16+:IPV4_HDR_BYTES*8] = {
        swap32(s.tunnel_dst[127:96]),
        swap32(s.tunnel_src[127:96]),
        swap16(checksum),
        protocol,
        s.ttl,
        16'h0040,
        16'h0000,
        swap16(16'(IPV4_HDR_BYTES) + (s.natt ? udp_length : esp_total)),
        traffic_class,
        8'h45
      };
      outer_bytes = ETHERTYPE_BYTES + IPV4_HDR_BYTES;
    end else if (s.mode == MODE_TUNNEL6) begin
      outer[15:0] = swap16(ETHERTYPE_IPV6);
      outer[16+:IPV6_HDR_BYTES*8] = {
        swap128(s.tunnel_dst),
        swap128(s.tunnel_src),
        s.ttl,
        protocol,
        swap16(s.natt ? udp_length : esp_total),
        16'h0000,
        {traffic_class[3:0], 4'h0},
        {4'h6, traffic_class[7:4]}
      };
      outer_bytes = ETHERTYPE_BYTES + IPV6_HDR_BYTES;
    end

    // UDP header, with the IPv6 checksum patched by the lane
    udp_bytes = s.natt ? UDP_HDR_BYTES : 0;
    esp = '0;
    esp[UDP_HDR_BYTES*8-1:0] = {
      16'h0000, swap16(udp_length), swap16(s.udp_dst_port), swap16(s.udp_src_port)
    };

    // ESP header and IV, which GMAC carries in the authenticated text instead
    esp_bytes = ESP_HDR_BYTES + (s.gmac ? 0 : IV_BYTES);
    esp[udp_bytes*8+:(ESP_HDR_BYTES+IV_BYTES)*8] = {
      swap64(s.seq), swap32(s.seq[31:0]), swap32(s.spi)
    };

    if (s.dir == DIR_OUT) begin
      job.hdr_template = outer | (esp << (8 * outer_bytes));
      job.hdr_len = HDR_TEMPLATE_LEN_W'(outer_bytes + udp_bytes + esp_bytes);
      if (s.mode == MODE_TRANSPORT) begin
        job.strip_offset = s.insert_offset;
        job.payload_offset = s.insert_offset;
        job.next_header = protocol;
      end else begin
        job.strip_offset = s.l3_offset - offset_t'(ETHERTYPE_BYTES);
        job.payload_offset = s.l3_offset;
        job.next_header = 8'(s.inner_l3 == L3_IPV6 ? 41 : 4);
      end
      job.udp_offset = job.strip_offset + offset_t'(outer_bytes);
    end else begin
      // Inbound tunnel leaves room for the inner EtherType, which the lane fills in
      job.hdr_template = '0;
      job.hdr_len = HDR_TEMPLATE_LEN_W'(s.mode == MODE_TRANSPORT ? 0 : ETHERTYPE_BYTES);
      job.strip_offset = s.mode == MODE_TRANSPORT ? s.insert_offset :
          s.l3_offset - offset_t'(ETHERTYPE_BYTES);
      job.payload_offset = s.payload_offset;
      job.udp_offset = s.insert_offset;
    end

    // Fields of the original header that transport mode rewrites
    job.next_header_offset = s.next_header_offset;
    job.ip_len_offset = s.l3_offset + offset_t'(s.inner_l3 == L3_IPV6 ? 4 : 2);
    job.ip_csum_offset = s.l3_offset + offset_t'(10);
    return job;
  endfunction

endmodule
