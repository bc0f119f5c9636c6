// Register file testbench

module tb_regs;
  import mcx_pkg::*;

  localparam int unsigned RING_W = 17;
  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Register table of the specification: offset, writable bits, reset value
  typedef struct {
    string       name;
    logic [15:0] offset;
    logic [31:0] writable;
    logic [31:0] reset_value;
  } register_t;

  register_t registers[$] = '{
      '{"ID", 16'h000, 32'h0, 32'h4d43_5801},
      '{"CONTROL", 16'h004, 32'h3, 32'h0},
      '{"CMD_BASE_LO", 16'h010, 32'hffff_ff80, 32'h0},
      '{"CMD_BASE_HI", 16'h014, 32'hffff_ffff, 32'h0},
      '{"CMD_SIZE", 16'h018, 32'h1f, 32'h0},
      '{"CMD_PROD", 16'h01c, 32'h1_ffff, 32'h0},
      '{"CMD_CONS", 16'h020, 32'h0, 32'h0},
      '{"CPL_BASE_LO", 16'h030, 32'hffff_ff80, 32'h0},
      '{"CPL_BASE_HI", 16'h034, 32'hffff_ffff, 32'h0},
      '{"CPL_SIZE", 16'h038, 32'h1f, 32'h0},
      '{"CPL_PROD", 16'h03c, 32'h0, 32'h0},
      '{"CPL_CONS", 16'h040, 32'h1_ffff, 32'h0},
      '{"EVT_BASE_LO", 16'h050, 32'hffff_ffc0, 32'h0},
      '{"EVT_BASE_HI", 16'h054, 32'hffff_ffff, 32'h0},
      '{"EVT_SIZE", 16'h058, 32'h1f, 32'h0},
      '{"EVT_PROD", 16'h05c, 32'h0, 32'h0},
      '{"EVT_CONS", 16'h060, 32'h1_ffff, 32'h0},
      '{"CTX_BASE_LO", 16'h070, 32'hffff_fc00, 32'h0},
      '{"CTX_BASE_HI", 16'h074, 32'hffff_ffff, 32'h0},
      '{"CTX_EPOCH", 16'h078, 32'hffff_ffff, 32'h0},
      '{"MSI_ADDR_LO", 16'h080, 32'hffff_fffc, 32'h0},
      '{"MSI_ADDR_HI", 16'h084, 32'hffff_ffff, 32'h0},
      '{"MSI_DATA", 16'h088, 32'hffff_ffff, 32'h0},
      '{"EVT_COAL_COUNT", 16'h08c, 32'hffff, 32'd8},
      '{"EVT_COAL_TIMER", 16'h090, 32'hff_ffff, 32'd4096},
      '{"INFLIGHT_OUT", 16'h0a0, 32'hff_ffff, 32'd32768},
      '{"INFLIGHT_IN", 16'h0a4, 32'hff_ffff, 32'd32768},
      '{"DRR_QUANTUM", 16'h0a8, 32'hffff, 32'd1024},
      '{"COLD_TIME", 16'h0ac, 32'hff_ffff, 32'd65536},
      '{"SEQ_LEASE", 16'h0b0, 32'hffff_ffff, 32'd65536},
      '{"SET_WAY_LIMIT", 16'h0b4, 32'hf, 32'd4},
      '{"RESERVE_OUT", 16'h0b8, 32'h7ff, 32'd32},
      '{"RESERVE_IN", 16'h0bc, 32'h7ff, 32'd32},
      '{"EVENTS_LOST", 16'h100, 32'h0, 32'h0}
  };

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned doorbells;

  logic [LITE_ADDR_W-1:0] awaddr;
  logic awvalid;
  logic awready;
  logic [LITE_DATA_W-1:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [LITE_ADDR_W-1:0] araddr;
  logic arvalid;
  logic arready;
  logic [LITE_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;

  global_cfg_t cfg;
  logic cmd_doorbell;
  logic [RING_W-1:0] cmd_prod;
  logic [RING_W-1:0] cpl_cons;
  logic [RING_W-1:0] evt_cons;
  logic status_idle;
  logic status_cmd_busy;
  logic status_ready;
  logic mem_error_set;
  logic race_armed = 1'b0;
  logic race_pulse = 1'b0;
  logic race_address_taken = 1'b0;
  logic race_data_taken = 1'b0;
  logic [RING_W-1:0] cmd_cons;
  logic [RING_W-1:0] cpl_prod;
  logic [RING_W-1:0] evt_prod;
  logic [31:0] events_lost;
  logic [DIRS-1:0][INGRESS_REASONS-1:0][63:0] ingress_count;
  logic [ACCESS_COUNTERS-1:0][31:0] access_count;

  mcx_regs dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awaddr  (awaddr),
      .s_axil_awvalid (awvalid),
      .s_axil_awready (awready),
      .s_axil_wdata   (wdata),
      .s_axil_wstrb   (wstrb),
      .s_axil_wvalid  (wvalid),
      .s_axil_wready  (wready),
      .s_axil_bresp   (bresp),
      .s_axil_bvalid  (bvalid),
      .s_axil_bready  (bready),
      .s_axil_araddr  (araddr),
      .s_axil_arvalid (arvalid),
      .s_axil_arready (arready),
      .s_axil_rdata   (rdata),
      .s_axil_rresp   (rresp),
      .s_axil_rvalid  (rvalid),
      .s_axil_rready  (rready),
      .cfg            (cfg),
      .cmd_doorbell   (cmd_doorbell),
      .cmd_prod       (cmd_prod),
      .cpl_cons       (cpl_cons),
      .evt_cons       (evt_cons),
      .status_idle    (status_idle),
      .status_cmd_busy(status_cmd_busy),
      .status_ready   (status_ready),
      .mem_error_set  (mem_error_set || race_pulse),
      .cmd_cons       (cmd_cons),
      .cpl_prod       (cpl_prod),
      .evt_prod       (evt_prod),
      .events_lost    (events_lost),
      .ingress_count  (ingress_count),
      .access_count   (access_count)
  );

  mcx_valid_ready_chk #(
      .WIDTH(2)
  ) u_b_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(bvalid),
      .ready(bready),
      .payload(bresp)
  );

  mcx_valid_ready_chk #(
      .WIDTH(LITE_DATA_W + 2)
  ) u_r_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(rvalid),
      .ready(rready),
      .payload({rdata, rresp})
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void finish_test();
    if (errors == 0) begin
      $display("TEST PASSED: %0d register checks", checks);
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
      $fatal(1, "%0d errors", errors);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      fail("watchdog");
      finish_test();
    end
    if (rst_n && cmd_doorbell) doorbells++;
  end

  // Pulse the error input in the cycle in which an armed write takes effect, the cycle after both
  // its address and its data have been taken
  always @(posedge clk) begin
    automatic logic address_taken = race_address_taken || (awvalid && awready);
    automatic logic data_taken = race_data_taken || (wvalid && wready);
    race_pulse <= race_armed && address_taken && data_taken &&
        !(race_address_taken && race_data_taken);
    race_address_taken <= race_armed && address_taken;
    race_data_taken <= race_armed && data_taken;
  end

  // Ready and valid outputs stay low from the first reset edge on
  logic reset_seen = 1'b0;
  always @(posedge clk) begin
    if (reset_seen && !rst_n && (awready || wready || arready || bvalid || rvalid)) begin
      fail("a ready or valid output is high in reset");
    end
    reset_seen <= !rst_n;
  end

  // Address and data of a write go out in a random order
  task automatic write(logic [15:0] address, logic [31:0] data, logic [3:0] strobes,
                       output logic [1:0] response);
    int unsigned address_delay = $urandom_range(2);
    int unsigned data_delay = $urandom_range(2);
    fork
      begin
        repeat (address_delay) @(posedge clk);
        awaddr  <= address;
        awvalid <= 1'b1;
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        repeat (data_delay) @(posedge clk);
        wdata  <= data;
        wstrb  <= strobes;
        wvalid <= 1'b1;
        do @(posedge clk); while (!wready);
        wvalid <= 1'b0;
      end
    join
    bready <= 1'b1;
    while (!bvalid) @(posedge clk);
    response = bresp;
    @(posedge clk);
    bready <= 1'b0;
  endtask

  task automatic read(logic [15:0] address, output logic [31:0] data, output logic [1:0] response);
    araddr  <= address;
    arvalid <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    while (!rvalid) @(posedge clk);
    data = rdata;
    response = rresp;
    @(posedge clk);
    rready <= 1'b0;
  endtask

  task automatic expect_read(logic [15:0] address, logic [31:0] expected, string what);
    logic [31:0] data;
    logic [ 1:0] response;
    read(address, data, response);
    checks++;
    if (data !== expected || response !== OKAY) begin
      fail($sformatf(
           "%s at 0x%03h: read %h resp %0d, expected %h", what, address, data, response, expected));
    end
  endtask

  task automatic expect_write(logic [15:0] address, logic [31:0] data, logic [3:0] strobes,
                              logic [1:0] expected, string what);
    logic [1:0] response;
    write(address, data, strobes, response);
    checks++;
    if (response !== expected) begin
      fail($sformatf("%s at 0x%03h: response %0d, expected %0d", what, address, response, expected
           ));
    end
  endtask

  task automatic check_reset_values(string when);
    foreach (registers[i]) begin
      expect_read(registers[i].offset, registers[i].reset_value, {when, " reset ", registers[i].name
                  });
    end
    expect_read(REG_STATUS, 32'h1, {when, " reset STATUS"});
  endtask

  // Every register: ones, zeros and a random pattern, masked by its writable bits
  task automatic check_read_write();
    foreach (registers[i]) begin
      logic [31:0] patterns[3];
      patterns = '{32'hffff_ffff, 32'h0, $urandom()};
      foreach (patterns[p]) begin
        logic [31:0] expected;
        expected = registers[i].writable == 0 ? registers[i].reset_value :
            patterns[p] & registers[i].writable;
        expect_write(registers[i].offset, patterns[p], 4'hf, OKAY, registers[i].name);
        expect_read(registers[i].offset, expected, registers[i].name);
      end
    end
  endtask

  task automatic check_strobes();
    expect_write(REG_MSI_DATA, 32'h1234_5678, 4'hf, OKAY, "full write");
    expect_write(REG_MSI_DATA, 32'hdead_beef, 4'h7, SLVERR, "partial strobes");
    expect_write(REG_MSI_DATA, 32'hdead_beef, 4'h0, SLVERR, "no strobes");
    expect_read(REG_MSI_DATA, 32'h1234_5678, "after partial writes");
  endtask

  task automatic check_unmapped();
    logic [15:0] holes[] = '{
        16'h00c,
        16'h024,
        16'h098,
        16'h0c0,
        16'h104,
        16'h280,
        16'h32c,
        16'hfffc
    };
    foreach (holes[h]) begin
      expect_write(holes[h], 32'hffff_ffff, 4'hf, OKAY, "unmapped write");
      expect_read(holes[h], 32'h0, "unmapped read");
    end
  endtask

  task automatic check_status();
    status_idle <= 1'b0;
    status_cmd_busy <= 1'b1;
    status_ready <= 1'b1;
    @(posedge clk);
    expect_read(REG_STATUS, 32'ha, "status inputs");
    mem_error_set <= 1'b1;
    @(posedge clk);
    mem_error_set <= 1'b0;
    expect_read(REG_STATUS, 32'he, "memory error set");
    expect_write(REG_STATUS, 32'hb, 4'hf, OKAY, "status write of zero to bit 2");
    expect_read(REG_STATUS, 32'he, "memory error kept");
    expect_write(REG_STATUS, 32'h4, 4'hf, OKAY, "status write one to clear");
    expect_read(REG_STATUS, 32'ha, "memory error cleared");

    // Keep an error that arrives in the cycle of the clear
    race_armed = 1'b1;
    expect_write(REG_STATUS, 32'h4, 4'hf, OKAY, "clear in the cycle of an error");
    race_armed = 1'b0;
    expect_read(REG_STATUS, 32'he, "memory error kept over its clear");
    expect_write(REG_STATUS, 32'h4, 4'hf, OKAY, "status write one to clear");
    expect_read(REG_STATUS, 32'ha, "memory error cleared");
    status_idle <= 1'b1;
    status_cmd_busy <= 1'b0;
  endtask

  task automatic check_engine_values();
    cmd_cons <= RING_W'($urandom());
    cpl_prod <= RING_W'($urandom());
    evt_prod <= RING_W'($urandom());
    events_lost <= $urandom();
    for (int a = 0; a < ACCESS_COUNTERS; a++) access_count[a] <= $urandom();
    @(posedge clk);
    expect_read(REG_CMD_CONS, 32'(cmd_cons), "CMD_CONS input");
    expect_read(REG_CPL_PROD, 32'(cpl_prod), "CPL_PROD input");
    expect_read(REG_EVT_PROD, 32'(evt_prod), "EVT_PROD input");
    expect_read(REG_EVENTS_LOST, events_lost, "EVENTS_LOST input");
    for (int a = 0; a < ACCESS_COUNTERS; a++) begin
      expect_read(REG_ACCESS_COUNT + 16'(4 * a), access_count[a], $sformatf("access counter %0d", a
                  ));
    end
  endtask

  // The high word read returns what the low word read captured
  task automatic check_counters();
    for (int d = 0; d < DIRS; d++) begin
      for (int r = 0; r < INGRESS_REASONS; r++) begin
        logic [15:0] low = REG_INGRESS_COUNT_OUT + 16'(64 * d + 8 * r);
        logic [63:0] value = {$urandom(), $urandom()};
        logic [31:0] high;
        ingress_count[d][r] <= value;
        @(posedge clk);
        expect_read(low, value[31:0], "counter low word");
        high = value[63:32];
        ingress_count[d][r][63:32] <= value[63:32] + 1;
        expect_read(low + 16'd4, high, "counter high word from the capture");
      end
    end
  endtask

  task automatic check_doorbell();
    int unsigned doorbells_before = doorbells;
    expect_write(REG_CMD_PROD, 32'h5, 4'hf, OKAY, "doorbell");
    if (doorbells != doorbells_before + 1 || cmd_prod != 17'h5)
      fail("doorbell write gave no pulse");
    expect_write(REG_CMD_PROD, 32'h5, 4'h3, SLVERR, "partial doorbell");
    if (doorbells != doorbells_before + 1) fail("a refused doorbell write gave a pulse");
    checks++;
  endtask

  // Read and write presented in one cycle: the write is served first
  task automatic check_same_cycle();
    logic [31:0] value = $urandom();
    expect_write(REG_CTX_EPOCH, 32'h0, 4'hf, OKAY, "epoch clear");
    awaddr  <= REG_CTX_EPOCH;
    awvalid <= 1'b1;
    wdata   <= value;
    wstrb   <= 4'hf;
    wvalid  <= 1'b1;
    araddr  <= REG_CTX_EPOCH;
    arvalid <= 1'b1;
    @(posedge clk);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b1;
    rready  <= 1'b1;
    while (!rvalid) @(posedge clk);
    checks++;
    if (rdata !== value) fail($sformatf("same-cycle read returned %h, expected %h", rdata, value));
    @(posedge clk);
    bready <= 1'b0;
    rready <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // Reset with settings written, and a read in the first cycle after it
  task automatic reset_and_first_access();
    expect_write(REG_CONTROL, 32'h3, 4'hf, OKAY, "enable");
    expect_write(REG_DRR_QUANTUM, 32'h77, 4'hf, OKAY, "quantum");
    rst_n <= 1'b0;
    cmd_cons <= '0;
    cpl_prod <= '0;
    evt_prod <= '0;
    events_lost <= '0;
    status_ready <= 1'b0;
    araddr <= REG_DRR_QUANTUM;
    arvalid <= 1'b1;
    repeat ($urandom_range(3, 1)) @(posedge clk);
    rst_n <= 1'b1;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    while (!rvalid) @(posedge clk);
    checks++;
    if (rdata !== 32'd1024) fail($sformatf("first read after reset returned %h", rdata));
    @(posedge clk);
    rready <= 1'b0;
    if (cfg.enable || cfg.msi_enable) fail("CONTROL survived reset");
    check_reset_values("after");
  endtask

  initial begin
    rst_n = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    status_idle = 1'b1;
    status_cmd_busy = 1'b0;
    status_ready = 1'b0;
    mem_error_set = 1'b0;
    cmd_cons = '0;
    cpl_prod = '0;
    evt_prod = '0;
    events_lost = '0;
    ingress_count = '0;
    access_count = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // The first access comes in the first cycle after reset
    $display("cycle %0d: reset values", cycle);
    check_reset_values("first");
    $display("cycle %0d: read and write of every register", cycle);
    check_read_write();
    check_strobes();
    check_unmapped();
    $display("cycle %0d: status, inputs and counters", cycle);
    check_status();
    check_engine_values();
    check_counters();
    check_doorbell();
    check_same_cycle();
    $display("cycle %0d: reset after writes", cycle);
    reset_and_first_access();
    finish_test();
  end

endmodule
