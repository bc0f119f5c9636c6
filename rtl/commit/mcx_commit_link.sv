// Dispatch register and chain link of commit

module mcx_commit_link
  import mcx_pkg::*;
  import mcx_commit_pkg::*;
#(
    parameter int unsigned CHAIN_COUNT = CHAIN_KEYS
) (
    input logic clk,
    input logic rst_n,

    // Dispatch, taken while a free tag is ready
    mcx_tag_if.sink dispatch,
    input logic pool_valid,
    input tag_t pool_tag,
    output logic take,
    output logic running,

    // Registered dispatch and the tail of its chain
    output logic         link_valid,
    output tag_t         link_tag,
    output chain_key_t   link_key,
    output logic         link_to_lane,
    output logic         link_dest_net,
    output logic         link_cut_through,
    input  tag_gen_t     link_gen,
    output commit_info_t link_record,
    output logic         tail_known,
    output chain_tail_t  tail
);

  // Leave reset one cycle before any port accepts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign dispatch.free_valid = running && pool_valid;
  assign dispatch.free_tag = pool_tag;
  assign dispatch.ready = running && pool_valid;
  assign take = dispatch.valid && dispatch.ready;

  chain_key_t take_key;
  logic link_bypass;
  chain_tail_t link_bypass_tail;
  commit_info_t link_info;
  chain_tail_t tail_read;
  logic [CHAIN_COUNT-1:0] tail_written;
  logic [2**CHAIN_KEY_W-1:0] tail_written_keys;

  assign take_key = chain_key(
      dispatch.chain_is_sa, dispatch.chain_slot, dispatch.dir, dispatch.tenant
  );

  // Widen the written flags to every key value, so every key reads a defined flag
  assign tail_written_keys = (2 ** CHAIN_KEY_W)'(tail_written);

  // Register the dispatch; a tail written last cycle is forwarded around the RAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_valid <= 1'b0;
    end else begin
      link_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      link_tag <= dispatch.free_tag;
      link_key <= take_key;
      link_bypass <= link_valid && link_key == take_key;
      tail_known <= tail_written_keys[take_key] || (link_valid && link_key == take_key);
      link_bypass_tail <= '{tag: link_tag, gen: link_gen};
      link_to_lane <= dispatch.to_lane;
      link_dest_net <= dispatch.dest == DEST_NET && dispatch.drop_reason == DROP_NONE;
      link_cut_through <= dispatch.cut_through_ok;
      link_info.packet.head <= dispatch.head;
      link_info.packet.tail <= dispatch.tail;
      link_info.packet.pages <= dispatch.pages;
      link_info.packet.length <= dispatch.length;
      link_info.packet.out_length <= dispatch.out_length;
      link_info.packet.tenant <= dispatch.tenant;
      link_info.packet.dir <= dispatch.dir;
      link_info.packet.sa <= dispatch.sa;
      link_info.packet.sa_valid <= dispatch.sa_valid;
      link_info.packet.host_status <= dispatch.host_status;
      link_info.packet.lane <= dispatch.lane;
      link_info.slot <= dispatch.chain_slot;
      link_info.pinned <= dispatch.chain_is_sa;
      link_info.version <= dispatch.version;
      link_info.seq <= dispatch.seq;
      link_info.window <= dispatch.window;
      link_info.drop_reason <= dispatch.drop_reason;
      link_info.dest <= dispatch.dest;
      link_info.to_lane <= dispatch.to_lane;
    end
  end

  // Last dispatched tag of every chain
  mcx_ram_1r1w #(
      .DEPTH(CHAIN_COUNT),
      .WIDTH($bits(chain_tail_t))
  ) u_tails (
      .clk  (clk),
      .ren  (take),
      .raddr(take_key),
      .rdata(tail_read),
      .wen  (link_valid),
      .waddr(link_key),
      .wdata({link_tag, link_gen})
  );

  // Chains never dispatched to since reset have no tail
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_written <= '0;
    end else if (link_valid) begin
      tail_written[link_key] <= 1'b1;
    end
  end

  assign tail = link_bypass ? link_bypass_tail : tail_read;

  always_comb begin
    link_record = link_info;
    link_record.packet.gen = link_gen;
  end

endmodule
