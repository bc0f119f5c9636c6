// Sequencing unit definitions

package mcx_seq_pkg;

  import mcx_pkg::*;

  // Cycles a pre-check waits before it goes ahead of commit reads
  localparam int unsigned PRECHECK_AGE = 4;

  // Lease writes in flight at once
  localparam int unsigned LEASE_DEPTH = 16;
  localparam int unsigned LEASE_COUNT_W = $clog2(LEASE_DEPTH + 1);
  localparam int unsigned LEASE_W = $clog2(LEASE_DEPTH);

  // Renewals waiting for room in the lease write queue, at most one per slot
  localparam int unsigned RENEWAL_DEPTH = 16;

  // Places of the lease write queue that a fill lease never takes, kept for renewals
  localparam int unsigned RENEWAL_RESERVE = 7;
  localparam int unsigned RENEWAL_W = $clog2(RENEWAL_DEPTH);
  localparam int unsigned RENEWAL_COUNT_W = $clog2(RENEWAL_DEPTH + 1);

  // Lease state of one outbound slot. While a renewal is in flight the older end applies.
  typedef struct packed {
    sa_t     sa;
    tenant_t tenant;
    seq_t    end_old;
    seq_t    end_new;
  } lease_word_t;

  // Slot and SA of one lease write, named again by an error response
  typedef struct packed {
    slot_t   slot;
    sa_t     sa;
    tenant_t tenant;
  } lease_owner_t;

  // One lease write for the memory port
  typedef struct packed {
    lease_owner_t owner;
    seq_t         value;
  } lease_write_t;

  // A lease end that passes 2^64 is stored as 0, the wrapped form that dispatch reads as spent
  function automatic seq_t lease_add(input seq_t base, input logic [31:0] length);
    logic [SEQ_W:0] sum;
    sum = {1'b0, base} + (SEQ_W + 1)'(length);
    return sum[SEQ_W] ? '0 : sum[SEQ_W-1:0];
  endfunction

endpackage
