// ChaCha20 block generator testbench

module tb_chacha_gen;

  import mcx_chacha_pkg::*;

  localparam int unsigned SIDE_W = 8;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned BLOCK_BYTES = CHACHA_BLOCK_W / BYTE_W;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned WATCHDOG_CYCLES = 100000;

  typedef struct {
    logic [CHACHA_KEY_W-1:0]     key;
    logic [CHACHA_NONCE_W-1:0]   nonce;
    logic [CHACHA_COUNTER_W-1:0] counter;
    int                          bytes;
    logic [CHACHA_BLOCK_W-1:0]   block;
  } request_t;

  typedef struct {
    int          index;
    int unsigned due;
  } flight_t;

  logic                               clk;
  logic                               rst_n;
  logic                               in_valid;
  logic                               in_ready;
  logic        [    CHACHA_KEY_W-1:0] in_key;
  logic        [  CHACHA_NONCE_W-1:0] in_nonce;
  logic        [CHACHA_COUNTER_W-1:0] in_counter;
  logic        [          SIDE_W-1:0] in_side;
  logic                               out_valid;
  logic        [  CHACHA_BLOCK_W-1:0] out_block;
  logic        [          SIDE_W-1:0] out_side;

  // Vectors and run state
  string                              scenario;
  request_t                           requests       [$];
  flight_t                            flights        [$];
  bit                                 accepted       [int unsigned];
  int unsigned                        cycle;
  int unsigned                        errors;
  int                                 next_request;
  int                                 blocks_checked;
  int                                 resets;
  int                                 offer_percent;
  bit                                 taken;

  mcx_chacha_gen #(
      .SIDE_W(SIDE_W)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_key    (in_key),
      .in_nonce  (in_nonce),
      .in_counter(in_counter),
      .in_side   (in_side),
      .out_valid (out_valid),
      .out_block (out_block),
      .out_side  (out_side)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic [CHACHA_BLOCK_W-1:0] head_mask(int bytes);
    return {CHACHA_BLOCK_W{1'b1}} << (BYTE_W * (BLOCK_BYTES - bytes));
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  task automatic finish_test();
    tb_lane_pkg::finish_test(
        errors, $sformatf("%s, %0d blocks checked, %0d resets", scenario, blocks_checked, resets));
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      fail($sformatf("watchdog: %0d of %0d requests taken", next_request, requests.size()));
      finish_test();
    end
  end

  // Generate and read the vectors, each expected block from the cryptography package or from a
  // typed-in example that the generator has held to it
  task automatic load_vectors(int seed);
    string reason;
    string kind;
    int    code;
    int    fd;
    fd = tb_lane_pkg::open_vectors("gen_chacha_vectors.py", "chacha_", scenario, seed, reason);
    if (fd == 0) begin
      fail(reason);
      finish_test();
    end
    forever begin
      if ($fscanf(fd, "%s", kind) != 1) begin
        fail("vector file ends without its end line");
        finish_test();
      end
      if (kind == "E") break;
      if (kind == "B") begin
        request_t                      request;
        logic     [  CHACHA_KEY_W-1:0] key;
        logic     [CHACHA_NONCE_W-1:0] nonce;
        logic     [CHACHA_BLOCK_W-1:0] block;
        int                            counter;
        int                            bytes;
        code = $fscanf(fd, "%h %h %d %d %h", key, nonce, counter, bytes, block);
        if (code != 5 || bytes < 1 || bytes > int'(BLOCK_BYTES)) begin
          fail("malformed block line");
          finish_test();
        end
        request.key = key;
        request.nonce = nonce;
        request.counter = CHACHA_COUNTER_W'(counter);
        request.bytes = bytes;
        request.block = block;
        requests.push_back(request);
      end else begin
        fail({"unknown vector line ", kind});
        finish_test();
      end
    end
    $fclose(fd);
    $display("tb: %s: %0d blocks to request", scenario, requests.size());
  endtask

  // Outputs, checked at the falling edge against the requests in flight
  task automatic check_outputs();
    if (out_valid) begin
      if (flights.size() == 0) begin
        fail("a block with no request in flight");
      end else begin
        flight_t flight = flights.pop_front();
        request_t request = requests[flight.index];
        logic [CHACHA_BLOCK_W-1:0] mask = head_mask(request.bytes);
        if (flight.due != cycle) begin
          fail($sformatf(
               "block %0d came out at cycle %0d, due at %0d", flight.index, cycle, flight.due));
        end
        if (out_side !== SIDE_W'(flight.index)) begin
          fail($sformatf(
               "block %0d side %0d, want %0d", flight.index, out_side, SIDE_W'(flight.index)));
        end
        if ((out_block & mask) !== (request.block & mask)) begin
          fail($sformatf(
               "block %0d (counter %0d): got %h, want %h",
               flight.index,
               request.counter,
               out_block & mask,
               request.block & mask
               ));
        end
        blocks_checked++;
        if (blocks_checked % 200 == 0) begin
          $display("tb: %0d blocks checked at cycle %0d", blocks_checked, cycle);
        end
      end
    end else if (flights.size() != 0 && flights[0].due == cycle) begin
      fail($sformatf("block %0d missing at cycle %0d", flights[0].index, cycle));
      void'(flights.pop_front());
    end
  endtask

  // A block taken STAGES cycles ago returns to the head next cycle, and nothing else holds a
  // request back. The second sample, with in_valid flipped, shows that ready never follows valid.
  task automatic check_ready();
    logic held_valid;
    logic flipped_ready;
    logic expected_ready;
    expected_ready = rst_n && !accepted.exists(cycle - CHACHA_STAGES);
    held_valid = in_valid;
    in_valid = !held_valid;
    #1;
    flipped_ready = in_ready;
    in_valid = held_valid;
    #1;
    if (in_ready !== flipped_ready) begin
      fail($sformatf(
           "in_ready is %0b with in_valid %0b and %0b with in_valid %0b",
           in_ready,
           held_valid,
           flipped_ready,
           !held_valid
           ));
    end
    if (in_ready !== expected_ready) begin
      fail($sformatf("in_ready %0b, want %0b", in_ready, expected_ready));
    end
  endtask

  task automatic offer(int index);
    in_valid   = 1'b1;
    in_key     = requests[index].key;
    in_nonce   = requests[index].nonce;
    in_counter = requests[index].counter;
    in_side    = SIDE_W'(index);
  endtask

  task automatic offer_junk();
    in_key     = {8{$urandom()}};
    in_nonce   = {3{$urandom()}};
    in_counter = $urandom();
    in_side    = SIDE_W'($urandom());
  endtask

  // One cycle from the falling edge: check, drive, and note whether the request is taken
  task automatic run_cycle();
    check_outputs();
    check_ready();
    if (!in_valid) begin
      if (next_request < requests.size() && tb_lane_pkg::chance(offer_percent)) begin
        offer(next_request);
      end else begin
        offer_junk();
      end
    end
    #1;
    taken = in_valid && in_ready;
    if (taken) begin
      flight_t flight;
      flight.index = next_request;
      flight.due   = cycle + CHACHA_GEN_LATENCY;
      flights.push_back(flight);
      accepted[cycle] = 1'b1;
      next_request++;
    end
    @(negedge clk);
    if (taken) in_valid = 1'b0;
  endtask

  // Reset in mid-stream with a request offered all through it. Every block in flight is lost,
  // and the next request is offered in the first cycle out of reset.
  task automatic reset_stream(int cycles);
    $display("tb: reset at cycle %0d for %0d cycles, %0d blocks in flight", cycle, cycles,
             flights.size());
    rst_n = 1'b0;
    flights.delete();
    accepted.delete();
    in_valid = 1'b1;
    offer_junk();
    repeat (cycles) begin
      check_ready();
      if (out_valid !== 1'b0) fail("out_valid in reset");
      @(negedge clk);
    end
    rst_n = 1'b1;
    resets++;
    if (next_request < requests.size()) begin
      offer(next_request);
    end else begin
      in_valid = 1'b0;
    end
    run_cycle();
    if (!taken && next_request < requests.size()) begin
      fail("the first request after reset was not taken");
    end
  endtask

  // Requests at full rate from an empty generator: one block every two cycles, every cycle
  // that no returning block claims
  task automatic run_full_rate(int count);
    int first = next_request;
    int unsigned start = cycle;
    int unsigned cycles;
    offer_percent = 100;
    while (next_request < first + count && next_request < requests.size()) run_cycle();
    cycles = cycle - start;
    $display("tb: full rate: %0d blocks taken in %0d cycles", next_request - first, cycles);
    if (2 * (next_request - first) < cycles) begin
      fail($sformatf("full rate took %0d blocks in %0d cycles", next_request - first, cycles));
    end
  endtask

  task automatic run_random(int count, int percent);
    int first = next_request;
    offer_percent = percent;
    while (next_request < first + count && next_request < requests.size()) run_cycle();
  endtask

  task automatic drain();
    offer_percent = 0;
    repeat (2 * CHACHA_GEN_LATENCY) run_cycle();
    if (flights.size() != 0) fail($sformatf("%0d blocks never came out", flights.size()));
  endtask

  initial begin
    int seed;
    int count;
    errors = 0;
    cycle = 0;
    next_request = 0;
    blocks_checked = 0;
    resets = 0;
    offer_percent = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    offer_junk();
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "rfc";
    seed = int'($urandom_range(999999));
    $display("tb: scenario %s, vector seed %0d, latency %0d cycles, %0d stages", scenario, seed,
             CHACHA_GEN_LATENCY, CHACHA_STAGES);
    load_vectors(seed);
    count = requests.size();

    // Start from reset, with a request offered in it
    @(negedge clk);
    reset_stream(RESET_CYCLES);

    if (scenario == "rfc") begin
      run_random(count / 2, 30);
      drain();
      run_full_rate(count);
    end else if (scenario == "random") begin
      run_full_rate(count / 3);
      drain();
      run_random(count / 3, 60);
      run_random(count, $urandom_range(10, 90));
    end else if (scenario == "reset") begin
      run_random(count / 4, 50);
      reset_stream($urandom_range(1, 6));
      run_full_rate(count / 4);
      reset_stream($urandom_range(1, 6));
      run_random(count / 4, 80);
      repeat ($urandom_range(CHACHA_GEN_LATENCY)) run_cycle();
      reset_stream(1);
      run_random(count, 70);
    end else begin
      fail({"unknown scenario ", scenario});
    end
    drain();
    if (next_request != requests.size()) begin
      fail($sformatf("%0d of %0d requests taken", next_request, requests.size()));
    end
    finish_test();
  end

endmodule
