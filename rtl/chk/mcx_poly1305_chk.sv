// Checkers on Poly1305

module mcx_poly1305_chk
  import mcx_poly_pkg::*;
#(
    parameter int unsigned BLOCK_COUNT_W = 11,
    parameter int unsigned SETS = 3,
    parameter int unsigned SET_W = 2,
    parameter int unsigned SUM_W = 29,
    parameter int unsigned TAG_DEPTH = 8,
    parameter int unsigned OWED_W = 4,
    // Power unit product tags, valid then set then power
    localparam int unsigned PowerWidth = $clog2(POLY_POWERS),
    localparam int unsigned TagWidth = 1 + SET_W + PowerWidth
) (
    input logic clk,
    input logic rst_n,

    input logic                     key_valid,
    input logic                     key_ready,
    input logic [            255:0] key,
    input logic [BLOCK_COUNT_W-1:0] key_blocks,
    input logic                     msg_valid,
    input logic                     msg_ready,
    input logic [            127:0] msg_block,
    input logic                     msg_last,
    input logic                     tag_valid,
    input logic                     tag_ready,
    input logic [            127:0] tag,

    input logic                                               msg_accept,
    input logic          [   BLOCK_COUNT_W-1:0]               remaining,
    input logic          [          OWED_W-1:0]               owed_q,
    input logic                                               final_valid,
    input logic                                               tag_space,
    input logic                                               product_valid,
    input poly_reduced_t                                      product,
    input logic                                               sum_valid,
    input logic          [      POLY_LIMBS-1:0][   SUM_W-1:0] collector_q,
    input logic                                               release_valid,
    input logic          [            SETS-1:0]               pow_used,
    input logic          [            SETS-1:0]               pow_pending,
    input logic          [POLY_MUL_LATENCY-1:0][TagWidth-1:0] pow_tags,
    input logic          [           SET_W-1:0]               pow_head,
    input logic                                               pow_product_valid,
    input logic          [           SET_W-1:0]               pow_product_set,
    input poly_reduced_t                                      pow_product
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam int unsigned MIN_BLOCKS = 2;
  localparam int unsigned MAX_BLOCKS = 1026;

  // The widths of the multiplier and collector hold while every limb stays under this bound
  localparam int unsigned LIMB_BOUND = (1 << POLY_LIMB_W) + (1 << 7);

  logic head_owed;

  function automatic logic limbs_bounded(input poly_reduced_t limbs);
    for (int k = 0; k < POLY_LIMBS; k++) begin
      if (int'(limbs[k]) >= LIMB_BOUND) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic sum_fits(input logic [POLY_LIMBS-1:0][SUM_W-1:0] sum,
                                    input poly_reduced_t limbs);
    for (int k = 0; k < POLY_LIMBS; k++) begin
      if ({1'b0, sum[k]} + (SUM_W + 1)'(limbs[k]) >= (SUM_W + 1)'(1 << SUM_W)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Handshakes
  mcx_valid_ready_chk #(
      .WIDTH(256 + BLOCK_COUNT_W)
  ) u_key_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (key_valid),
      .ready  (key_ready),
      .payload({key, key_blocks})
  );

  mcx_valid_ready_chk #(
      .WIDTH(128 + 1)
  ) u_msg_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (msg_valid),
      .ready  (msg_ready),
      .payload({msg_block, msg_last})
  );

  mcx_valid_ready_chk #(
      .WIDTH(128)
  ) u_tag_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (tag_valid),
      .ready  (tag_ready),
      .payload(tag)
  );

  // Ports in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !key_ready && !msg_ready && !tag_valid)
  else $error("a port offers a transfer in reset");

  // Requests
  a_block_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      key_valid |-> int'(key_blocks) >= MIN_BLOCKS && int'(key_blocks) <= MAX_BLOCKS)
  else $error("job of %0d blocks", key_blocks);

  a_last_on_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      msg_accept |-> msg_last == (remaining == BLOCK_COUNT_W'(1)))
  else $error("last flag %0b with %0d blocks left in the job", msg_last, remaining);

  // Tag credits
  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) final_valid |-> tag_space)
  else $error("tag pushed into a full FIFO");

  a_owed_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(owed_q) <= TAG_DEPTH)
  else $error("%0d tags owed", owed_q);

  // Limb bounds that the datapath widths rely on
  a_product_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) product_valid |-> limbs_bounded(
      product
  ))
  else $error("accumulator product limb above its bound");

  a_power_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pow_product_valid |-> limbs_bounded(
      pow_product
  ))
  else $error("power limb above its bound");

  a_collector_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sum_valid |-> sum_fits(
      collector_q, product
  ))
  else $error("collector limb overflows");

  // Power sets
  // Every product of a job is in before its last block, so a set is never freed under one
  always_comb begin
    head_owed = pow_pending[pow_head];
    for (int stage = 0; stage < POLY_MUL_LATENCY; stage++) begin
      if (pow_tags[stage][TagWidth-1] && pow_tags[stage][PowerWidth+:SET_W] == pow_head)
        head_owed = 1'b1;
    end
  end

  a_release_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      release_valid |-> pow_used[pow_head] && !head_owed)
  else $error("set %0d released while free or owed a product", pow_head);

  a_power_into_used :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pow_product_valid |-> pow_used[pow_product_set])
  else $error("power written into free set %0d", pow_product_set);

endmodule

bind mcx_poly1305 mcx_poly1305_chk #(
    .BLOCK_COUNT_W(BLOCK_COUNT_W),
    .SETS         (SETS),
    .SET_W        ($clog2(SETS)),
    .SUM_W        (SUM_W),
    .TAG_DEPTH    (TAG_DEPTH),
    .OWED_W       (OWED_W)
) u_poly1305_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .key_valid        (key_valid),
    .key_ready        (key_ready),
    .key              (key),
    .key_blocks       (key_blocks),
    .msg_valid        (msg_valid),
    .msg_ready        (msg_ready),
    .msg_block        (msg_block),
    .msg_last         (msg_last),
    .tag_valid        (tag_valid),
    .tag_ready        (tag_ready),
    .tag              (tag),
    .msg_accept       (msg_accept),
    .remaining        (remaining),
    .owed_q           (owed_q),
    .final_valid      (final_valid),
    .tag_space        (tag_space),
    .product_valid    (product_valid),
    .product          (product),
    .sum_valid        (sum_valid),
    .collector_q      (collector_q),
    .release_valid    (msg_accept && msg_last),
    .pow_used         (u_pow.used_q),
    .pow_pending      (u_pow.pending),
    .pow_tags         (u_pow.tag_q),
    .pow_head         (u_pow.head_set_q),
    .pow_product_valid(u_pow.product_tag.valid),
    .pow_product_set  (u_pow.product_tag.set),
    .pow_product      (u_pow.product)
);
