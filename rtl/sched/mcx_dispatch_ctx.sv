// Dispatch context read and the checks that need only the context
module mcx_dispatch_ctx
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      pick_valid,
    input logic      pick_flush,
    input logic      pick_pending,
    input pkt_desc_t read_desc,

    mcx_ctx_rd_if.client ctx,

    // Checked packet with its keys and pre-check request, one cycle after the context
    output logic          s4_valid,
    output check_t        s4_check,
    output key_material_t s4_keys,
    output logic          precheck_push,
    output precheck_req_t precheck_in
);

  logic s1_valid;
  logic s2_valid;
  logic s3_valid;
  logic s1_flush;
  logic s2_flush;
  logic s3_flush;
  logic s4_flush;
  logic s1_pending;
  logic s2_pending;
  logic s3_pending;
  logic s4_pending;
  pkt_desc_t s2_desc;
  pkt_desc_t s3_desc;
  pkt_desc_t s4_desc;
  crypto_ctx_t s4_ctx;
  logic s3_apply;
  logic s4_apply;
  logic dst_match;

  assign ctx.req_valid = s1_valid && !s1_flush && read_desc.action == ACTION_APPLY;
  assign ctx.req_slot = read_desc.slot;
  assign ctx.req_version = read_desc.version;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      s1_valid <= pick_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_flush   <= pick_flush;
    s1_pending <= pick_pending;
    if (s1_valid) begin
      s2_desc <= read_desc;
      s2_flush <= s1_flush;
      s2_pending <= s1_pending;
    end
    if (s2_valid) begin
      s3_desc <= s2_desc;
      s3_flush <= s2_flush;
      s3_pending <= s2_pending;
    end
  end

  // A flushed packet reads no context and only takes a tag
  assign s3_apply = s3_desc.action == ACTION_APPLY && !s3_flush;

  // Register the context where it enters the unit, so no path runs on from the cache's read
  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_desc <= s3_desc;
      s4_flush <= s3_flush;
      s4_apply <= s3_apply;
      s4_pending <= s3_pending;
      s4_ctx <= ctx.resp_ctx;
    end
  end

  // Both fields hold an IPv4 address in bits 127:96
  assign dst_match = s4_ctx.cfg.tunnel_dst == s4_desc.dst_addr;

  always_comb begin
    s4_check = '0;
    s4_check.desc = s4_desc;
    s4_check.apply = s4_apply;
    s4_check.flushed = s4_flush;
    s4_check.flush_pending = s4_flush && s4_pending;

    // A packet from a queue passed lookup, so an apply packet holds a pin on its line
    s4_check.flush_pinned = s4_flush && !s4_pending && s4_desc.action == ACTION_APPLY;
    if (s4_apply) begin
      s4_check.owner_fail = s4_ctx.cfg.valid && s4_ctx.cfg.tenant != s4_desc.pkt.tenant;

      // Transport mode protects whole datagrams only, so a fragment of an owned transport SA
      // takes the tenant default. So does a frame whose final destination the parser could not
      // read when the SA adds a UDP header, because its pseudo-header would be wrong.
      s4_check.transport_default = s4_desc.pkt.dir == DIR_OUT &&
          (s4_desc.fragment || (s4_desc.route_unread && s4_ctx.cfg.natt)) &&
          s4_ctx.cfg.valid && s4_ctx.cfg.mode == MODE_TRANSPORT && !s4_check.owner_fail;
      s4_check.dst_fail = s4_desc.pkt.dir == DIR_IN && !dst_match;
      s4_check.invalid_fail = !s4_ctx.cfg.valid || s4_ctx.deleted ||
          s4_ctx.cfg.dir != s4_desc.pkt.dir;
      s4_check.cfg = s4_ctx.cfg;

      // Only an inbound packet that passes the context checks takes a window read
      s4_check.precheck = s4_desc.pkt.dir == DIR_IN && !s4_check.owner_fail &&
          !s4_check.dst_fail && !s4_check.invalid_fail;

      // Limits less this packet, so the decision is one compare
      s4_check.bytes_hard_on = s4_ctx.limits.bytes_hard != '0;
      s4_check.packets_hard_on = s4_ctx.limits.packets_hard != '0;
      s4_check.bytes_soft_on = s4_ctx.limits.bytes_soft != '0;
      s4_check.packets_soft_on = s4_ctx.limits.packets_soft != '0;
      s4_check.bytes_hard_room = $signed({1'b0, s4_ctx.limits.bytes_hard}) -
          $signed((SEQ_W + 1)'(s4_desc.pkt.length));
      s4_check.packets_hard_room = $signed({1'b0, s4_ctx.limits.packets_hard}) - 1;
      s4_check.bytes_soft_room = $signed({1'b0, s4_ctx.limits.bytes_soft}) -
          $signed((SEQ_W + 1)'(s4_desc.pkt.length));
      s4_check.packets_soft_room = $signed({1'b0, s4_ctx.limits.packets_soft}) - 1;
    end
  end

  assign s4_keys = '{
          aes256: s4_ctx.cfg.suite == SUITE_GCM256 || s4_ctx.cfg.suite == SUITE_GMAC256,
          round_keys: s4_ctx.round_keys,
          h_powers: s4_ctx.h_powers
      };

  // Pre-check requests in packet order
  assign precheck_push = s4_valid && s4_check.precheck;
  assign precheck_in = '{
          slot: s4_desc.slot,
          esn: s4_ctx.cfg.esn,
          window: s4_ctx.cfg.window,
          seq_low: s4_desc.seq_low
      };

endmodule
