// Tag pick and record read

module mcx_commit_pick
  import mcx_pkg::*;
#(
    parameter int unsigned TAG_COUNT = TAGS
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [TAG_COUNT-1:0] candidates,
    input  logic                 out_taken,
    output logic                 read,
    output tag_t                 read_tag,
    output logic                 out_valid,
    output tag_t                 out_tag,
    output logic                 staged,
    output tag_t                 staged_tag
);

  logic [TAG_COUNT-1:0] busy;
  logic found;
  tag_t pick;
  tag_t start;
  logic stage_valid;
  tag_t stage_tag;
  logic out_advance;
  logic stage_advance;

  // Tags already on their way are not picked again
  always_comb begin
    busy = '0;
    if (stage_valid) begin
      busy[stage_tag] = 1'b1;
    end
    if (out_valid) begin
      busy[out_tag] = 1'b1;
    end
  end

  // Round robin over the ready tags
  mcx_ffs_from #(
      .N(TAG_COUNT)
  ) u_pick (
      .vector(candidates & ~busy),
      .start (start),
      .found (found),
      .index (pick)
  );

  // Pick, then read the record while the tag moves to the output
  assign out_advance = !out_valid || out_taken;
  assign stage_advance = !stage_valid || out_advance;
  assign read = stage_valid && out_advance;
  assign read_tag = stage_tag;
  assign staged = stage_valid;
  assign staged_tag = stage_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      out_valid <= 1'b0;
      start <= '0;
    end else begin
      if (stage_advance) begin
        stage_valid <= found;
        if (found) begin
          start <= pick + 1'b1;
        end
      end
      if (out_advance) begin
        out_valid <= stage_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_advance) begin
      stage_tag <= pick;
    end
    if (read) begin
      out_tag <= stage_tag;
    end
  end

endmodule
