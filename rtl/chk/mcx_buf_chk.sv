// Buffer page conservation checker

module mcx_buf_chk
  import mcx_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic [PAGE_COUNT_W-1:0] occupancy [TENANTS][DIRS],
    input logic [PAGE_COUNT_W-1:0] free_pages
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  int unsigned charged;

  always_comb begin
    charged = 0;
    for (int t = 0; t < TENANTS; t++) begin
      for (int d = 0; d < DIRS; d++) begin
        charged += int'(occupancy[t][d]);
      end
    end
  end

  // Every page is either charged to a tenant or free
  a_pages_conserved :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) charged + int'(free_pages) == PAGES)
  else $error("charged %0d plus free %0d is not %0d pages", charged, free_pages, PAGES);

endmodule
