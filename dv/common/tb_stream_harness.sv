// Stream driver and scoreboard for in-order valid/ready blocks
module tb_stream_harness #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned CAPACITY = 4,
    parameter bit EXACT = 1'b1,
    parameter bit HAS_COUNT = 1'b1,
    parameter int unsigned COUNT_WIDTH = 3
) (
    output logic                   clk,
    output logic                   rst_n,
    output logic                   in_valid,
    input  logic                   in_ready,
    output logic [      WIDTH-1:0] in_data,
    input  logic                   out_valid,
    output logic                   out_ready,
    input  logic [      WIDTH-1:0] out_data,
    input  logic [COUNT_WIDTH-1:0] count
);

  localparam int unsigned PhaseCycles = 1500;
  localparam int unsigned FullRateWarmup = 16;
  localparam int unsigned DrainLimit = 4 * CAPACITY + 64;

  typedef enum int unsigned {
    PhaseRandom,
    PhaseFullRate,
    PhaseFill,
    PhaseDrain
  } phase_e;

  logic [WIDTH-1:0] model[$];
  int unsigned cycle;
  int unsigned cycles;
  int unsigned errors;
  int unsigned pushes;
  int unsigned pops;
  int unsigned resets;
  int unsigned reset_left;
  int unsigned phase_cycle;
  int unsigned valid_percent;
  int unsigned ready_percent;
  longint unsigned offered_percent;
  phase_e phase;
  bit draining;

  function automatic logic [WIDTH-1:0] random_word();
    return tb_common_pkg::random_word#(WIDTH)::draw();
  endfunction

  function automatic bit chance(int unsigned percent);
    return tb_common_pkg::chance(percent);
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    $display("stream test: width %0d, capacity %0d, %0d cycles", WIDTH, CAPACITY, cycles);
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
  end

  // Pick the next phase and its rates
  task automatic next_phase();
    phase_cycle = 0;
    case ($urandom_range(
        5
    ))
      0: phase = PhaseFullRate;
      1: phase = PhaseFill;
      2: phase = PhaseDrain;
      default: phase = PhaseRandom;
    endcase
    valid_percent = phase == PhaseFullRate ? 100 : $urandom_range(5, 100);
    ready_percent = phase == PhaseFullRate ? 100 : $urandom_range(5, 100);
    if (phase == PhaseFill) ready_percent = 0;
    if (phase == PhaseDrain) valid_percent = 0;
  endtask

  always @(posedge clk) begin
    cycle++;

    if (!rst_n) begin
      model.delete();
    end else begin
      // Compare the ports with the model before this edge's transfers
      if (EXACT && in_ready !== (model.size() < CAPACITY)) begin
        fail($sformatf("in_ready %b with %0d held", in_ready, model.size()));
      end
      if (EXACT && out_valid !== (model.size() > 0)) begin
        fail($sformatf("out_valid %b with %0d held", out_valid, model.size()));
      end
      if (HAS_COUNT && count !== COUNT_WIDTH'(model.size())) begin
        fail($sformatf("count %0d with %0d held", count, model.size()));
      end
      if (CAPACITY > 1 && phase == PhaseFullRate && phase_cycle > FullRateWarmup &&
          !(out_valid && out_ready)) begin
        fail("bubble on a full-rate stream");
      end

      // Transfers
      if (out_valid && out_ready) begin
        if (model.size() == 0) begin
          fail("pop from an empty stream");
        end else begin
          if (out_data !== model[0]) begin
            fail($sformatf("out_data %h, expected %h", out_data, model[0]));
          end
          void'(model.pop_front());
          pops++;
        end
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushes++;
      end
    end

    // Reset in mid-traffic now and then
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        in_valid <= 1'b1;
        in_data <= random_word();
        next_phase();
      end
    end else if (!draining && cycle > 8 && $urandom_range(2999) == 0) begin
      resets++;
      reset_left = $urandom_range(1, 4);
      rst_n <= 1'b0;
      in_valid <= 1'b0;
      $display("cycle %0d: reset for %0d cycles with %0d held", cycle, reset_left, model.size());
    end else if (cycle == 4) begin
      rst_n <= 1'b1;
      next_phase();
    end

    // Drive the next cycle
    if (rst_n && reset_left == 0) begin
      phase_cycle++;
      if (phase_cycle == PhaseCycles) next_phase();
      offered_percent += valid_percent < ready_percent ? valid_percent : ready_percent;
      if (!in_valid || in_ready) begin
        in_valid <= !draining && chance(valid_percent);
        in_data  <= random_word();
      end
      out_ready <= draining || chance(ready_percent);
    end

    // Progress, end and watchdog
    if (cycle % 5000 == 0) begin
      $display("cycle %0d: %0d pushed, %0d popped, %0d resets", cycle, pushes, pops, resets);
    end
    if (cycle == cycles) begin
      draining <= 1'b1;
      phase = PhaseRandom;
    end
    if (draining && rst_n && model.size() == 0 && !in_valid && !out_valid) begin
      finish();
    end
    if (cycle > cycles + DrainLimit) begin
      fail($sformatf("watchdog: %0d words not drained", model.size()));
      finish();
    end
  end

  // Require a quarter of the transfers that the drawn rates offered, because slow phases can be drawn
  task automatic finish();
    $display("%0d pushed, %0d popped, %0d offered at the drawn rates, %0d resets, %0d errors", pushes, pops,
             offered_percent / 100, resets, errors);
    if (errors == 0 && 400 * longint'(pops) > offered_percent && pops > cycles / 100) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  endtask

endmodule
