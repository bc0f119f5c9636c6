// Pipelined word sum

module mcx_parse_sum #(
    parameter int unsigned WORDS = 32,
    parameter int unsigned LEVELS_PER_STAGE = 2,
    parameter bit REGISTER_LAST = 1'b1,
    localparam int unsigned Levels = $clog2(WORDS),
    localparam int unsigned SumWidth = 16 + Levels
) (
    input  logic                      clk,
    input  logic [   WORDS-1:0][15:0] words,
    output logic [SumWidth-1:0]       sum
);

  localparam int unsigned Leaves = 1 << Levels;

  // Pad the leaves to a power of two
  logic [SumWidth-1:0] leaf[Leaves];

  for (genvar index = 0; index < Leaves; index++) begin : g_leaf
    if (index < WORDS) begin : g_word
      assign leaf[index] = SumWidth'(words[index]);
    end else begin : g_pad
      assign leaf[index] = '0;
    end
  end

  // Add pairs, registering after every LEVELS_PER_STAGE levels and after the last if asked
  for (genvar level = 1; level <= Levels; level++) begin : g_level
    localparam int unsigned Nodes = Leaves >> level;
    localparam bit Registered = (level % LEVELS_PER_STAGE) == 0 ||
        (REGISTER_LAST && level == Levels);

    logic [SumWidth-1:0] node[Nodes];

    for (genvar index = 0; index < Nodes; index++) begin : g_node
      logic [SumWidth-1:0] pair_sum;

      if (level == 1) begin : g_from_leaves
        assign pair_sum = leaf[2*index] + leaf[2*index+1];
      end else begin : g_from_level
        assign pair_sum = g_level[level-1].node[2*index] + g_level[level-1].node[2*index+1];
      end

      if (Registered) begin : g_flop
        always_ff @(posedge clk) begin
          node[index] <= pair_sum;
        end
      end else begin : g_wire
        assign node[index] = pair_sum;
      end
    end
  end

  assign sum = g_level[Levels].node[0];

endmodule
