// Commit unit records

package mcx_commit_pkg;

  import mcx_pkg::*;

  // Order chains: one per cache slot, then one per tenant and direction
  localparam int unsigned CHAIN_KEYS = SLOTS + QUEUES;
  localparam int unsigned CHAIN_KEY_W = $clog2(CHAIN_KEYS);

  typedef logic [CHAIN_KEY_W-1:0] chain_key_t;

  // Sources of retire events, one a cycle each
  localparam int unsigned RETIRE_SOURCES = 4;
  localparam int unsigned RETIRE_RELEASE = 0;
  localparam int unsigned RETIRE_COMMIT = 1;
  localparam int unsigned RETIRE_STARTED = 2;
  localparam int unsigned RETIRE_STAGED = 3;

  // Chain tail as kept per chain
  typedef struct packed {
    tag_t     tag;
    tag_gen_t gen;
  } chain_tail_t;

  // What an egress port needs of a packet
  typedef struct packed {
    tag_gen_t                gen;
    page_t                   head;
    page_t                   tail;
    logic [PAGE_COUNT_W-1:0] pages;
    pkt_len_t                length;
    pkt_len_t                out_length;
    tenant_t                 tenant;
    dir_e                    dir;
    sa_t                     sa;
    logic                    sa_valid;
    host_status_e            host_status;
    lane_t                   lane;
  } release_info_t;

  // Everything commit needs of a packet, written once at dispatch
  typedef struct packed {
    release_info_t            packet;
    slot_t                    slot;
    logic                     pinned;
    logic                     version;
    seq_t                     seq;
    logic [WINDOW_SIZE_W-1:0] window;
    drop_reason_e             drop_reason;
    dest_e                    dest;
    logic                     to_lane;
  } commit_info_t;

  // Lane result kept per tag until commit
  typedef struct packed {
    logic     icv_ok;
    logic     pad_ok;
    pkt_len_t out_length;
  } lane_result_t;

  typedef enum logic [1:0] {
    FINISH_NET  = 2'd0,
    FINISH_HOST = 2'd1,
    FINISH_DROP = 2'd2
  } finish_kind_e;

  // Commit decision waiting for its replay answer and its outputs
  typedef struct packed {
    finish_kind_e  kind;
    logic          replay_check;
    drop_reason_e  drop_reason;
    tag_t          tag;
    release_info_t packet;
    slot_t         slot;
    logic          pinned;
    logic          version;
  } finish_entry_t;

  // Released packet waiting at an egress port
  typedef struct packed {
    tag_t          tag;
    release_info_t packet;
    logic          fully_written;
  } egress_entry_t;

  function automatic chain_key_t chain_key(input logic is_sa, input slot_t slot, input dir_e dir,
                                           input tenant_t tenant);
    return is_sa ? CHAIN_KEY_W'(slot) : CHAIN_KEY_W'(SLOTS) + CHAIN_KEY_W'({dir, tenant});
  endfunction

endpackage
