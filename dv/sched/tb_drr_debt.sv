// DRR debt of queues that empty

`timescale 1ns / 1ps

module tb_drr_debt;
  import mcx_pkg::*;
  import mcx_sched_pkg::*;

  localparam int QUANTUM = 1024;
  localparam int TENANT_FIRST = 1;
  localparam int TENANT_LAST = 6;
  localparam int PICKS = 6000;

  // Queue that holds one packet at a time, or one that stays backlogged
  typedef enum {
    QUEUE_SINGLE,
    QUEUE_BACKLOGGED
  } kind_e;

  typedef struct {
    int    tenant;
    int    weight;
    int    length;
    kind_e kind;
  } queue_cfg_t;

  // Reference DRR of one direction, by the rules of the specification
  class drr_model_c;
    queue_cfg_t queues[$];
    int debt[$];
    int position;
    int deficit;
    logic in_turn;
    int picks;
    int skipped_turns;
    int debt_turns;
    int credit_dropped;

    function new(queue_cfg_t queues[$]);
      this.queues = queues;
      foreach (queues[i]) debt.push_back(0);
      position = queues.size() - 1;
      in_turn = 1'b0;
      picks = 0;
      skipped_turns = 0;
      debt_turns = 0;
      credit_dropped = 0;
    endfunction

    // End the current turn: keep a debt, drop unspent credit
    function void end_turn();
      if (deficit < 0) begin
        debt[position] = -deficit;
      end else begin
        debt[position] = 0;
        if (deficit > 0) credit_dropped++;
      end
      in_turn = 1'b0;
    endfunction

    // Tenant of the next pick. Every queue is non-empty when its turn starts, because a single
    // packet is put back in a later turn of another queue.
    function int next_pick();
      forever begin
        if (!in_turn) begin
          position = (position + 1) % queues.size();
          deficit  = queues[position].weight * QUANTUM - debt[position];
          in_turn  = 1'b1;
          if (debt[position] != 0) debt_turns++;
          if (deficit <= 0) skipped_turns++;
        end
        if (deficit > 0) return queues[position].tenant;
        end_turn();
      end
    endfunction

    // Charge the pick, and end the turn when its queue empties
    function void take();
      deficit -= queues[position].length;
      picks++;
      if (queues[position].kind == QUEUE_SINGLE) end_turn();
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [QUEUES-1:0] queue_nonempty;
  logic allow;
  logic pick_valid;
  dir_e pick_dir;
  queue_t pick_queue;
  list_t [DIRS-1:0] current_list;
  pkt_len_t pick_length;
  logic return_valid;
  dir_e return_dir;
  pkt_len_t return_length;

  mcx_tenant_cfg_if tenant_cfg ();

  queue_cfg_t plan[DIRS][$];
  drr_model_c model[DIRS];
  int length_of[DIRS][int];
  kind_e kind_of[DIRS][int];
  int weight_of[int];
  logic refill[DIRS][int];
  int allow_percent;
  int errors = 0;
  int picks = 0;
  longint cycle = 0;

  always #1 clk = ~clk;

  mcx_drr dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .quantum            (16'(QUANTUM)),
      .inflight_limit_out (24'hffffff),
      .inflight_limit_in  (24'hffffff),
      .tenant_cfg         (tenant_cfg),
      .queue_nonempty     (queue_nonempty),
      .allow              (allow),
      .pick_valid         (pick_valid),
      .pick_dir           (pick_dir),
      .pick_queue         (pick_queue),
      .current_list       (current_list),
      .pick_length        (pick_length),
      .return_valid       (return_valid),
      .return_dir         (return_dir),
      .return_length      (return_length),
      .flush_charge_valid (1'b0),
      .flush_charge_dir   (DIR_OUT),
      .flush_charge_length('0),
      .park_refund_valid  (1'b0),
      .park_refund_length ('0),
      .growth_valid       (1'b0),
      .growth_queue       ('0),
      .growth_bytes       ('0)
  );

  function automatic void fail(string message);
    $display("ERROR [%0d] %s", cycle, message);
    errors++;
  endfunction

  // Frame length at the head of the picked queue
  always_comb begin
    int tenant;
    tenant = int'(pick_queue >> 1);
    pick_length = '0;
    if (length_of[pick_dir].exists(tenant)) pick_length = pkt_len_t'(length_of[pick_dir][tenant]);
  end

  task automatic configure(int tenant, int weight);
    @(negedge clk);
    tenant_cfg.valid = 1'b1;
    tenant_cfg.tenant = tenant_t'(tenant);
    tenant_cfg.cfg = '0;
    tenant_cfg.cfg.weight = WEIGHT_W'(weight);
    @(negedge clk);
    tenant_cfg.valid = 1'b0;
  endtask

  // Offer the slot in most cycles, with gaps as dispatch credits make them
  always @(negedge clk) begin
    allow <= rst_n && $urandom_range(99) < allow_percent;
  end

  // Compare every pick with the model, empty a single packet's queue, and put its next packet back
  // at the first pick of another queue of its direction, after its turn has ended
  always @(posedge clk) begin
    cycle <= cycle + 1;
    return_valid <= rst_n && pick_valid;
    return_dir <= pick_dir;
    return_length <= pick_length;
    if (rst_n && pick_valid) begin
      int tenant;
      int expected;
      tenant   = int'(pick_queue >> 1);
      expected = model[pick_dir].next_pick();
      if (int'(pick_queue) % 2 != int'(pick_dir)) fail("pick of a queue of the other direction");
      if (tenant != expected) begin
        fail($sformatf(
             "direction %0d pick %0d: tenant %0d picked, the model picks tenant %0d",
             pick_dir,
             model[pick_dir].picks,
             tenant,
             expected
             ));
      end
      model[pick_dir].take();
      picks++;
      for (int i = 0; i < plan[pick_dir].size(); i++) begin
        int other;
        other = plan[pick_dir][i].tenant;
        if (refill[pick_dir][other] && other != tenant) begin
          queue_nonempty[2*other+int'(pick_dir)] <= 1'b1;
          refill[pick_dir][other] = 1'b0;
        end
      end
      if (kind_of[pick_dir].exists(tenant) && kind_of[pick_dir][tenant] == QUEUE_SINGLE) begin
        queue_nonempty[int'(pick_queue)] <= 1'b0;
        refill[pick_dir][tenant] = 1'b1;
      end
    end
  end

  // Queues of one direction: single jumbo packets at several weights beside backlogged queues
  function automatic void add(dir_e dir, int tenant, int weight, int length, kind_e kind);
    queue_cfg_t entry;
    entry = '{tenant: tenant, weight: weight, length: length, kind: kind};
    plan[dir].push_back(entry);
    length_of[dir][tenant] = length;
    kind_of[dir][tenant] = kind;
    refill[dir][tenant] = 1'b0;
    weight_of[tenant] = weight;
  endfunction

  initial begin
    int watchdog;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400000;
    repeat (watchdog) @(posedge clk);
    $display("ERROR watchdog expired after %0d cycles", watchdog);
    $display("TEST FAILED: watchdog");
    $finish;
  end

  initial begin
    if (!$value$plusargs("allow=%d", allow_percent)) allow_percent = 70;
    tenant_cfg.valid = 1'b0;
    tenant_cfg.tenant = '0;
    tenant_cfg.cfg = '0;
    queue_nonempty = '0;

    // Weights 1 and 4 leave a debt of several quanta, weight 12 a credit that is dropped
    add(DIR_OUT, 1, 1, 9216, QUEUE_SINGLE);
    add(DIR_OUT, 2, 4, 9216, QUEUE_SINGLE);
    add(DIR_OUT, 3, 12, 9216, QUEUE_SINGLE);
    add(DIR_OUT, 4, 8, 594, QUEUE_BACKLOGGED);
    add(DIR_OUT, 6, 2, 1518, QUEUE_BACKLOGGED);
    add(DIR_IN, 2, 4, 9216, QUEUE_SINGLE);
    add(DIR_IN, 4, 8, 1518, QUEUE_BACKLOGGED);
    add(DIR_IN, 5, 1, 9216, QUEUE_SINGLE);
    add(DIR_IN, 6, 2, 594, QUEUE_BACKLOGGED);
    foreach (model[d]) model[d] = new(plan[d]);

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    for (int t = TENANT_FIRST; t <= TENANT_LAST; t++) begin
      if (weight_of.exists(t)) configure(t, weight_of[t]);
    end
    $display("[%0d] quantum %0d bytes, slot offered %0d %% of cycles", cycle, QUANTUM,
             allow_percent);
    for (int d = 0; d < DIRS; d++) begin
      for (int i = 0; i < plan[d].size(); i++) begin
        $display("  direction %0d tenant %0d: weight %0d, %0d-byte frames, %s", d,
                 plan[d][i].tenant, plan[d][i].weight, plan[d][i].length,
                 plan[d][i].kind == QUEUE_SINGLE ? "one packet at a time" : "backlogged");
      end
    end

    // Fill every queue at once
    @(negedge clk);
    for (int d = 0; d < DIRS; d++) begin
      for (int i = 0; i < plan[d].size(); i++) queue_nonempty[2*plan[d][i].tenant+d] = 1'b1;
    end
    while (picks < PICKS && errors < 10) @(posedge clk);

    foreach (model[d]) begin
      $display(
          "direction %0d: %0d picks, %0d turns started in debt, %0d turns skipped for debt, %0d credits dropped",
          d, model[d].picks, model[d].debt_turns, model[d].skipped_turns, model[d].credit_dropped);
      if (model[d].skipped_turns == 0)
        fail($sformatf("direction %0d never skipped a turn for debt", d));
      if (d == DIR_OUT && model[d].credit_dropped == 0) fail("no queue emptied with credit left");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
