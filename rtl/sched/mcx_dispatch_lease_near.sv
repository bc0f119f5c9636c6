// Lease end in reach
module mcx_dispatch_lease_near
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
(
    input  seq_t lease_end,
    input  seq_t seq_now,
    output logic near
);

  localparam int unsigned NearK = LEASE_MARGIN + 1;
  localparam int unsigned NearW = $clog2(NearK + 1);
  localparam int unsigned NearHighW = SEQ_W - NearW;

  logic [NearW:0] near_low;
  logic [NearHighW-1:0] near_end_high;
  logic [NearHighW-1:0] near_seq_high;
  logic [NearHighW-1:0] near_diff;
  logic near_high_equal;
  logic near_high_next;

  // The lease is near its end when lease_end - seq_now <= NearK. The difference is split at bit
  // NearW (NearK < 2^NearW): its low part comes from a narrow subtraction with its borrow, and its
  // high part is zero when the high parts are equal (no borrow) or when the lease end's is the
  // sequence number's plus one (borrow). The second holds when the bits that differ are a run
  // from bit 0 and the sequence number holds ones below the top of the run and a zero at its
  // top, or when the high part of the sequence number is all ones and that of the lease end
  // zero. Each test is an equality or a reduction, so no carry runs along the 64 bits in the
  // cycle of the sequence read response.
  assign near_low = {1'b0, lease_end[NearW-1:0]} - {1'b0, seq_now[NearW-1:0]};
  assign near_end_high = lease_end[SEQ_W-1:NearW];
  assign near_seq_high = seq_now[SEQ_W-1:NearW];
  assign near_diff = near_end_high ^ near_seq_high;
  assign near_high_equal = near_diff == '0;
  assign near_high_next = (near_diff[0] && ((near_diff >> 1) & ~near_diff) == '0 &&
      (near_diff & (near_seq_high ^ (near_diff >> 1))) == '0) ||
      (&near_seq_high && near_end_high == '0);
  assign near = (near_low[NearW] ? near_high_next : near_high_equal) &&
      near_low[NearW-1:0] <= NearW'(NearK);

endmodule
