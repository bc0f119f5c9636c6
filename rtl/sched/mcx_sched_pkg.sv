// Scheduler definitions
package mcx_sched_pkg;

  import mcx_pkg::*;

  // Fill holds, one for each lease write the sequencing unit keeps in flight
  localparam int unsigned LEASE_HOLDS = 16;
  localparam int unsigned HOLD_W = $clog2(LEASE_HOLDS);

  // Lease-end holds, each with a list of packets parked at dispatch and a list of later arrivals.
  // There is one for every renewal the sequencing unit can keep in flight or waiting.
  localparam int unsigned PARK_HOLDS = 32;
  localparam int unsigned PARK_W = $clog2(PARK_HOLDS);

  // Lists: 128 queues, then 32 MSHR lists, one pending list per tenant, the fill hold lists and
  // the two lists of each lease-end hold
  localparam int unsigned MSHR_BASE = QUEUES;
  localparam int unsigned PENDING_BASE = QUEUES + MSHRS;
  localparam int unsigned HOLD_BASE = PENDING_BASE + TENANTS;
  localparam int unsigned PARK_BASE = HOLD_BASE + LEASE_HOLDS;
  localparam int unsigned LISTS = PARK_BASE + 2 * PARK_HOLDS;
  localparam int unsigned LIST_W = $clog2(LISTS);

  // Pop candidates: the current queue of each direction, the pending list in retry and the list
  // being flushed
  localparam int unsigned CANDIDATES = DIRS + 2;
  localparam int unsigned CAND_W = 2;
  localparam int unsigned RETRY_CANDIDATE = DIRS;
  localparam int unsigned FLUSH_CANDIDATE = DIRS + 1;

  // Packets of one tenant popped for dispatch and not yet committed
  localparam int unsigned OUTSTANDING_W = TAG_W + 1;

  // Deficits carry a sign, and a debt is at most one packet
  localparam int unsigned SIGNED_DEFICIT_W = DEFICIT_W + 2;
  localparam int unsigned DEBT_W = PKT_LEN_W;

  // Token buckets count 1/256 byte, and each is topped up once a sweep of all queues
  localparam int unsigned BUCKET_W = 24 + 8 + 1;
  localparam int unsigned SWEEP_SHIFT = QUEUE_W;

  localparam int unsigned INFLIGHT_W = 25;

  // ESP growth of one outbound frame is at most 85 bytes (IPv6 and UDP outer headers, ESP header,
  // IV, trailer with three pad bytes, ICV). A queue owes at most the growth of the packets between
  // its pick and the decision stage until its next grant.
  localparam int unsigned GROWTH_W = 7;
  localparam int unsigned OWED_W = 12;

  // Packets picked but not yet past the check queue, enough to cover the inbound pre-check
  localparam int unsigned CHECK_DEPTH = 8;
  localparam int unsigned CREDIT_W = $clog2(CHECK_DEPTH + 1);

  // A packet that leaves at most this many numbers of its acknowledged lease, while the renewal is
  // open, opens a lease-end hold for its SA. Up to CHECK_DEPTH packets are under credits, and one
  // more is picked in the cycle of the decision.
  localparam int unsigned LEASE_MARGIN = CHECK_DEPTH + 1;

  // Pre-checks waiting to issue or waiting in the decision stage, at most one per credit and the
  // packet in the decision stage
  localparam int unsigned PRECHECK_DEPTH = CHECK_DEPTH + 1;

  // Decided packets holding keys, until their lane takes the job
  localparam int unsigned JOB_DEPTH = 6;
  localparam int unsigned JOB_COUNT_W = $clog2(JOB_DEPTH + 1);

  // Keys of every packet under a credit, in the decision stage or in the job backlog
  localparam int unsigned KEY_DEPTH = 16;

  typedef logic [LIST_W-1:0] list_t;
  typedef logic [HOLD_W-1:0] hold_t;
  typedef logic [PARK_W-1:0] park_t;

  // Drop applied to descriptors as they are read, set by the splice of an unusable fill
  typedef struct packed {
    logic         drop;
    drop_reason_e reason;
  } mark_t;

  // A link inside an MSHR list carries the mark of its list on, any other link starts a new one
  typedef struct packed {
    page_t    next;
    pkt_len_t length;
    logic     carry;
    mark_t    mark;
  } link_t;

  typedef enum logic [1:0] {
    DRR_SEEK  = 2'd0,
    DRR_SCALE = 2'd1,
    DRR_LOAD  = 2'd2,
    DRR_SERVE = 2'd3
  } drr_state_e;


  typedef logic signed [SEQ_W:0] room_t;

  // Packet with its context checks, waiting for the sequence and lifetime reads
  typedef struct packed {
    pkt_desc_t desc;
    logic      apply;
    logic      owner_fail;
    logic      transport_default;
    logic      dst_fail;
    logic      invalid_fail;
    logic      precheck;
    logic      flushed;
    logic      flush_pinned;
    logic      flush_pending;
    sa_cfg_t   cfg;
    logic      bytes_hard_on;
    logic      packets_hard_on;
    logic      bytes_soft_on;
    logic      packets_soft_on;
    room_t     bytes_hard_room;
    room_t     packets_hard_room;
    room_t     bytes_soft_room;
    room_t     packets_soft_room;
  } check_t;

  // Outbound state written by one decision, kept two cycles for forwarding
  typedef struct packed {
    logic        seq_valid;
    logic        life_valid;
    slot_t       slot;
    tenant_t     tenant;
    sa_t         sa;
    seq_t        next_seq;
    life_count_t count;
    logic        soft_crossed;
    logic        hard_crossed;
    logic        seq_overflow;
  } record_t;

  // Decided packet waiting for its tag and lane
  typedef struct packed {
    logic                     chain_is_sa;
    slot_t                    slot;
    tenant_t                  tenant;
    dir_e                     dir;
    sa_t                      sa;
    logic                     sa_valid;
    logic                     version;
    dest_e                    dest;
    host_status_e             host_status;
    drop_reason_e             drop_reason;
    logic                     to_lane;
    logic                     parked;
    logic                     keys_held;
    logic                     cut_through_ok;
    logic                     flushed;
    logic                     flush_pending;
    page_t                    head;
    page_t                    tail;
    logic [PAGE_COUNT_W-1:0]  pages;
    pkt_len_t                 length;
    pkt_len_t                 out_length;
    seq_t                     seq;
    logic [WINDOW_SIZE_W-1:0] window;
  } hand_t;

  // Inbound pre-check request and its answer
  typedef struct packed {
    slot_t                    slot;
    logic                     esn;
    logic [WINDOW_SIZE_W-1:0] window;
    logic [31:0]              seq_low;
  } precheck_req_t;

  typedef struct packed {
    seq_t check_seq;
    logic replay;
  } precheck_result_t;

  // Tag and lane of a job waiting for its header template
  typedef struct packed {
    tag_t                 tag;
    lane_t                lane;
    page_t                head;
    logic [PKT_LEN_W-1:0] blocks;
  } job_entry_t;

  function automatic list_t queue_list(input tenant_t tenant, input dir_e dir);
    return list_t'({tenant, dir});
  endfunction

  // Parked list and arrival list of a lease-end hold
  function automatic list_t park_list(input park_t hold);
    return list_t'(PARK_BASE) + list_t'({hold, 1'b0});
  endfunction

  function automatic list_t arrival_list(input park_t hold);
    return list_t'(PARK_BASE) + list_t'({hold, 1'b1});
  endfunction

endpackage
