// Lease-end test proof harness

module mcx_lease_near_formal
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
(
    // The test has no state, and the clock only gives the solver its steps
    // verilator lint_off UNUSEDSIGNAL
    input logic clk,
    // verilator lint_on UNUSEDSIGNAL
    input seq_t lease_end,
    input seq_t seq_now
);

  localparam int unsigned NearK = LEASE_MARGIN + 1;

  logic near;
  seq_t remaining;

  mcx_dispatch_lease_near u_near (
      .lease_end(lease_end),
      .seq_now  (seq_now),
      .near     (near)
  );

  // Compare with the full subtraction modulo 2^64
  assign remaining = lease_end - seq_now;

  always_comb begin
    a_near_is_subtraction : assert (near == (remaining <= SEQ_W'(NearK)));
  end

  // Reach both borrow cases and the wrap of the high part
  always_comb begin
    c_near_borrow : cover (near && lease_end[3:0] < seq_now[3:0] && lease_end[SEQ_W-1:4] != '0);
    c_near_wrap : cover (near && seq_now[SEQ_W-1:4] == '1 && lease_end[SEQ_W-1:4] == '0);
    c_far_one_high : cover (!near && lease_end[SEQ_W-1:4] == seq_now[SEQ_W-1:4] + 1'b1);
  end

endmodule
