// Register file testbench
module tb_mcx_regfile #(
    parameter int unsigned DEPTH = 40,
    parameter int unsigned WIDTH = 10,
    parameter int unsigned ROW_WORDS = 8,
    parameter int unsigned READS = 3,
    parameter int unsigned WRITES = 2
);

  localparam int unsigned AddrWidth = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned Rows = (DEPTH + ROW_WORDS - 1) / ROW_WORDS;
  localparam int unsigned RowAddrWidth = Rows > 1 ? $clog2(Rows) : 1;

  logic clk;
  logic rst_n;
  logic [RowAddrWidth-1:0] row_addr;
  logic [ROW_WORDS-1:0][WIDTH-1:0] row_data;
  logic [READS-1:0][AddrWidth-1:0] read_addr;
  logic [READS-1:0][WIDTH-1:0] read_data;
  logic [WRITES-1:0] write_en;
  logic [WRITES-1:0][AddrWidth-1:0] write_addr;
  logic [WRITES-1:0][WIDTH-1:0] write_data;

  mcx_regfile #(
      .DEPTH    (DEPTH),
      .WIDTH    (WIDTH),
      .ROW_WORDS(ROW_WORDS),
      .READS    (READS),
      .WRITES   (WRITES)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .row_addr  (row_addr),
      .row_data  (row_data),
      .read_addr (read_addr),
      .read_data (read_data),
      .write_en  (write_en),
      .write_addr(write_addr),
      .write_data(write_data)
  );

  // Reference: one word per address, zero after reset and past the end
  logic [WIDTH-1:0] model[DEPTH];
  int unsigned checks;
  int unsigned errors;
  int unsigned cycles;
  int unsigned checked;

  function automatic logic [WIDTH-1:0] model_read(int unsigned address);
    return address < DEPTH ? model[address] : '0;
  endfunction

  // Compare every read port against the model
  task automatic check_reads();
    for (int p = 0; p < READS; p++) begin
      checks++;
      if (read_data[p] !== model_read(read_addr[p])) begin
        errors++;
        $display("ERROR: read port %0d at %0d gave %h, expected %h", p, read_addr[p], read_data[p],
                 model_read(read_addr[p]));
      end
    end
    for (int w = 0; w < ROW_WORDS; w++) begin
      checks++;
      if (row_data[w] !== model_read(row_addr * ROW_WORDS + w)) begin
        errors++;
        $display("ERROR: row %0d word %0d gave %h, expected %h", row_addr, w, row_data[w],
                 model_read(row_addr * ROW_WORDS + w));
      end
    end
  endtask

  // Draw an address that hits a small group often, so ports collide
  function automatic int unsigned draw_address(int unsigned span);
    return $urandom_range(3) == 0 ? $urandom_range(3) : $urandom_range(span - 1);
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    $display("register file test: depth %0d, width %0d, row %0d, %0d reads, %0d writes", DEPTH,
             WIDTH, ROW_WORDS, READS, WRITES);
    rst_n = 1'b0;
    write_en = '1;
    row_addr = '0;
    read_addr = '0;
    write_addr = '0;
    write_data = '1;
    for (int a = 0; a < DEPTH; a++) model[a] = '0;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      // Reset again now and then, with writes offered that must not land
      rst_n = !(cycle < 3 || cycle % 4999 == 4000);

      row_addr = RowAddrWidth'(draw_address(2 ** RowAddrWidth));
      for (int p = 0; p < READS; p++) read_addr[p] = AddrWidth'(draw_address(2 ** AddrWidth));
      for (int p = 0; p < WRITES; p++) begin
        write_en[p]   = $urandom_range(1);
        write_addr[p] = AddrWidth'(draw_address(2 ** AddrWidth));
        write_data[p] = WIDTH'($urandom());
      end

      // The words are unknown until the first reset
      #1
      if (cycle >= 1) begin
        check_reads();
        checked++;
      end

      @(posedge clk);
      if (!rst_n) begin
        for (int a = 0; a < DEPTH; a++) model[a] = '0;
      end else begin
        for (int p = 0; p < WRITES; p++) begin
          if (write_en[p] && write_addr[p] < DEPTH) model[write_addr[p]] = write_data[p];
        end
      end
      #1;
      if (cycle % 5000 == 4999) $display("%0d reads checked, %0d errors", checks, errors);
    end

    $display("%0d reads checked, %0d errors", checks, errors);
    if (errors == 0 && checked == cycles - 1 && checks == checked * (READS + ROW_WORDS))
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
