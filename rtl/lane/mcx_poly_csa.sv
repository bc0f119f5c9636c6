// Carry-save adder tree

module mcx_poly_csa #(
    parameter int unsigned ROWS  = 3,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned LEFT  = 2
) (
    input  logic [ROWS-1:0][WIDTH-1:0] rows,
    output logic [LEFT-1:0][WIDTH-1:0] left_rows
);

  // Rows left after a number of full-adder levels, each taking three rows to two
  function automatic int unsigned rows_after(input int unsigned levels);
    int unsigned count = ROWS;
    for (int unsigned level = 0; level < levels; level++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels = 0;
    while (rows_after(levels) > LEFT) levels++;
    return levels;
  endfunction

  localparam int unsigned LEVELS = level_count();
  localparam int unsigned COUNT_OUT = rows_after(LEVELS);

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = rows_after(level);
    logic [COUNT-1:0][WIDTH-1:0] level_rows;

    if (level == 0) begin : g_input
      assign level_rows = rows;
    end else begin : g_compress
      localparam int unsigned ABOVE = rows_after(level - 1);
      localparam int unsigned GROUPS = ABOVE / 3;

      // Full adders on every group of three rows, and the rows left over passed down
      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        logic [WIDTH-1:0] a;
        logic [WIDTH-1:0] b;
        logic [WIDTH-1:0] c;
        assign a = g_level[level-1].level_rows[3*group];
        assign b = g_level[level-1].level_rows[3*group+1];
        assign c = g_level[level-1].level_rows[3*group+2];
        assign level_rows[2*group] = a ^ b ^ c;
        assign level_rows[2*group+1] = {
          (a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0]) | (b[WIDTH-2:0] & c[WIDTH-2:0]),
          1'b0
        };
      end
      for (genvar rest = 0; rest < ABOVE % 3; rest++) begin : g_rest
        assign level_rows[2*GROUPS+rest] = g_level[level-1].level_rows[3*GROUPS+rest];
      end
    end
  end

  // Pad with zero rows when fewer are left than asked for
  for (genvar row = 0; row < LEFT; row++) begin : g_left
    if (row < COUNT_OUT) begin : g_row
      assign left_rows[row] = g_level[LEVELS].level_rows[row];
    end else begin : g_zero
      assign left_rows[row] = '0;
    end
  end

endmodule
