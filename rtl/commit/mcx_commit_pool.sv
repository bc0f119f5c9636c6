// Commit tag free pool

module mcx_commit_pool
  import mcx_pkg::*;
#(
    parameter int unsigned TAG_COUNT = TAGS
) (
    input  logic           clk,
    input  logic           rst_n,
    output logic           free_valid,
    output tag_t           free_tag,
    input  logic           take,
    input  logic           give,
    input  tag_t           give_tag,
    output logic [TAG_W:0] free_count
);

  localparam int unsigned FreshWidth = $clog2(TAG_COUNT) + 1;
  localparam int unsigned RecycledWidth = $clog2(TAG_COUNT + 1);

  logic [FreshWidth-1:0] fresh;
  logic fresh_left;
  logic recycled_valid;
  tag_t recycled_tag;
  logic [RecycledWidth-1:0] recycled_count;
  // verilator lint_off UNUSEDSIGNAL
  logic give_ready;
  // verilator lint_on UNUSEDSIGNAL

  // Hand out never-used tags first, so reset needs no fill of the pool
  assign fresh_left = !fresh[FreshWidth-1];
  assign free_valid = fresh_left || recycled_valid;
  assign free_tag   = fresh_left ? tag_t'(fresh[FreshWidth-2:0]) : recycled_tag;
  assign free_count = (TAG_W + 1)'(TAG_COUNT) - (TAG_W + 1)'(fresh) + (TAG_W + 1)'(recycled_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh <= '0;
    end else if (take && fresh_left) begin
      fresh <= fresh + 1'b1;
    end
  end

  // Freed tags, never more than TAG_COUNT
  mcx_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_COUNT)
  ) u_recycled (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(give),
      .in_ready(give_ready),
      .in_data(give_tag),
      .out_valid(recycled_valid),
      .out_ready(take && !fresh_left),
      .out_data(recycled_tag),
      .count(recycled_count)
  );

endmodule
