// Phases, checks and report shared by the RAM testbenches
module tb_ram_common #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    output logic clk
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);

  typedef enum int unsigned {
    PhaseFill,
    PhaseReadBack,
    PhaseRandom
  } phase_e;

  phase_e phase;
  int unsigned cycle;
  int unsigned cycles;
  int unsigned errors;
  int unsigned reads_checked;

  initial begin
    clk   = 1'b0;
    phase = PhaseFill;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    $display("RAM test: %0d x %0d, %0d random cycles", DEPTH, WIDTH, cycles);
    forever #5 clk = !clk;
  end

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic logic [WIDTH-1:0] random_word();
    return tb_common_pkg::random_word#(WIDTH)::draw();
  endfunction

  function automatic bit chance(int unsigned percent);
    return tb_common_pkg::chance(percent);
  endfunction

  // Half of the accesses stay near the last address, to meet recent writes
  function automatic logic [AddrWidth-1:0] random_addr(logic [AddrWidth-1:0] recent);
    if (chance(50) && recent < AddrWidth'(DEPTH)) return recent;
    return AddrWidth'($urandom_range(DEPTH - 1));
  endfunction

  // Compare the macro tiling with the one the test list expects
  task automatic check_mapping(int unsigned depth, int unsigned width, int unsigned rows,
                               int unsigned cols);
    int unsigned expected[4];
    int unsigned actual[4];
    string names[4];
    names  = '{"macro_depth", "macro_width", "macro_rows", "macro_cols"};
    actual = '{depth, width, rows, cols};
    $display("mapping: %0d x %0d macro, %0d rows by %0d columns", depth, width, rows, cols);
    foreach (names[index]) begin
      if (!$value$plusargs({names[index], "=%d"}, expected[index])) begin
        fail($sformatf("+%s not given", names[index]));
      end else if (actual[index] != expected[index]) begin
        fail($sformatf("%s %0d, expected %0d", names[index], actual[index], expected[index]));
      end
    end
  endtask

  task automatic check_read(logic [WIDTH-1:0] rdata, logic [WIDTH-1:0] expected);
    reads_checked++;
    if (rdata !== expected) fail($sformatf("rdata %h, expected %h", rdata, expected));
  endtask

  // Report the phase as a bit, because Verilator faults on the enum named through the instance
  function automatic bit filling();
    return phase == PhaseFill;
  endfunction

  function automatic bit reading_back();
    return phase == PhaseReadBack;
  endfunction

  // Step through the phases, report and stop
  function automatic int unsigned advance(int unsigned step);
    cycle++;
    if (cycle % 5000 == 0) begin
      $display("cycle %0d: %0d reads checked, %0d errors", cycle, reads_checked, errors);
    end
    if (cycle == 2 * DEPTH + cycles + 2) begin
      $display("%0d reads checked, %0d errors", reads_checked, errors);
      if (errors == 0 && reads_checked > DEPTH + cycles / 4) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end
    if (phase != PhaseRandom && step == DEPTH - 1) begin
      phase = phase == PhaseFill ? PhaseReadBack : PhaseRandom;
      return 0;
    end
    return step + 1;
  endfunction

endmodule
