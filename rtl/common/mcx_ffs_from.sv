// Find first set at or after a start index
module mcx_ffs_from #(
    parameter int unsigned N = 128,
    localparam int unsigned IndexWidth = N > 1 ? $clog2(N) : 1
) (
    input  logic [         N-1:0] vector,
    input  logic [IndexWidth-1:0] start,
    output logic                  found,
    output logic [IndexWidth-1:0] index
);

  // The search runs over the bits at or after start, then the whole vector, as one 2P-bit vector
  // (P the next power of two), so the wrap costs a single extra tree level.
  localparam int unsigned Half = 1 << IndexWidth;
  localparam int unsigned Levels = IndexWidth + 1;

  logic [N-1:0] at_or_after;
  logic [2*Half-1:0] leaves;

  // Mask the bits before start
  assign at_or_after = {N{1'b1}} << start;

  assign leaves = {Half'(vector), Half'(vector & at_or_after)};

  // Priority tree, lower half first
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Nodes = (2 * Half) >> level;

    logic [Nodes-1:0] valid;
    logic [IndexWidth-1:0] position[Nodes];

    if (level == 0) begin : g_leaf
      assign valid = leaves;
      for (genvar node = 0; node < Nodes; node++) begin : g_node
        assign position[node] = '0;
      end
    end else begin : g_merge
      for (genvar node = 0; node < Nodes; node++) begin : g_node
        logic left_valid;
        logic right_valid;
        logic [IndexWidth-1:0] right_position;

        assign left_valid  = g_level[level-1].valid[2*node];
        assign right_valid = g_level[level-1].valid[2*node+1];
        if (level <= IndexWidth) begin : g_offset
          assign right_position = g_level[level-1].position[2*node+1] | IndexWidth'(1 << (level - 1));
        end else begin : g_wrap
          assign right_position = g_level[level-1].position[2*node+1];
        end
        assign valid[node] = left_valid || right_valid;
        assign position[node] = left_valid ? g_level[level-1].position[2*node] : right_position;
      end
    end
  end

  assign found = g_level[Levels].valid[0];
  assign index = g_level[Levels].position[0];

endmodule
