// Commit tag free pool

module mcx_commit_pool
  import mcx_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    output logic           free_valid,
    output tag_t           free_tag,
    input  logic           take,
    input  logic           give,
    input  tag_t           give_tag,
    output logic [TAG_W:0] free_count
);

  logic [TAG_W:0] fresh;
  logic fresh_left;
  logic recycled_valid;
  tag_t recycled_tag;
  logic [TAG_W:0] recycled_count;
  // verilator lint_off UNUSEDSIGNAL
  logic give_ready;
  // verilator lint_on UNUSEDSIGNAL

  // Hand out never-used tags first, so reset needs no fill of the pool
  assign fresh_left = !fresh[TAG_W];
  assign free_valid = fresh_left || recycled_valid;
  assign free_tag   = fresh_left ? fresh[TAG_W-1:0] : recycled_tag;
  assign free_count = (TAG_W + 1)'(TAGS) - fresh + recycled_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh <= '0;
    end else if (take && fresh_left) begin
      fresh <= fresh + 1'b1;
    end
  end

  // Freed tags, never more than TAGS
  mcx_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS)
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
