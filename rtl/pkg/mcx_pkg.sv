// Maceio-IPsec shared definitions

package mcx_pkg;

  // Streams
  localparam int unsigned DATA_W = 512;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned KEEP_W = BEAT_BYTES;
  localparam int unsigned MAX_FRAME_BYTES = 9216;
  localparam int unsigned MIN_FRAME_BYTES = 60;
  localparam int unsigned PKT_LEN_W = 14;
  localparam int unsigned PARSE_WINDOW_BYTES = 256;
  localparam int unsigned OFFSET_W = 9;

  // Tenants, SAs and cache slots
  localparam int unsigned TENANTS = 64;
  localparam int unsigned TENANT_W = 6;
  localparam int unsigned SA_COUNT = 16384;
  localparam int unsigned SA_W = 14;
  localparam int unsigned CACHE_SETS = 128;
  localparam int unsigned CACHE_SET_W = 7;
  localparam int unsigned CACHE_WAYS = 8;
  localparam int unsigned CACHE_WAY_W = 3;
  localparam int unsigned CACHE_LINES = CACHE_SETS * CACHE_WAYS;
  localparam int unsigned MSHRS = 32;
  localparam int unsigned MSHR_W = 5;
  localparam int unsigned SLOTS = CACHE_LINES + MSHRS;
  localparam int unsigned SLOT_W = 11;
  localparam int unsigned OLD_CTX_ENTRIES = 4;
  localparam int unsigned OLD_CTX_W = 2;
  localparam int unsigned PIN_W = 10;

  // SPI table
  localparam int unsigned SPI_BUCKETS = 2048;
  localparam int unsigned SPI_BUCKET_W = 11;
  localparam int unsigned SPI_WAYS = 4;
  localparam int unsigned SPI_MAX_MOVES = 8;

  // Packet buffer
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned BANK_DEPTH = 512;
  localparam int unsigned BANK_ADDR_W = 9;
  localparam int unsigned CELL_W = 1024;
  localparam int unsigned CELL_BYTES = CELL_W / 8;
  localparam int unsigned PAGE_BYTES = 2 * CELL_BYTES;
  localparam int unsigned PAGES = 1024;
  localparam int unsigned PAGE_W = 10;
  localparam int unsigned PAGE_COUNT_W = 11;
  localparam int unsigned MAX_PKT_PAGES = 38;

  // Scheduling
  localparam int unsigned DIRS = 2;
  localparam int unsigned QUEUES = TENANTS * DIRS;
  localparam int unsigned QUEUE_W = 7;
  localparam int unsigned DEFICIT_W = 24;
  localparam int unsigned WEIGHT_W = 8;

  // Lanes and commit
  localparam int unsigned LANES = 6;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned KEY_SLOTS = 4;
  localparam int unsigned KEY_SLOT_W = 2;
  localparam int unsigned AES_BLOCK_W = 128;
  localparam int unsigned AES_ROUND_KEYS = 15;
  localparam int unsigned H_POWERS = 4;
  localparam int unsigned LANE_QUEUE_LIMIT_BLOCKS = 64;
  localparam int unsigned TAGS = 256;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned TAG_GEN_W = 8;
  localparam int unsigned XBAR_OUTPUTS = LANES + 2;
  localparam int unsigned XBAR_OUTPUT_W = 3;

  // Replay and sequencing
  localparam int unsigned WINDOW_MAX = 1024;
  localparam int unsigned WINDOW_MIN = 32;
  localparam int unsigned WINDOW_SIZE_W = 11;
  localparam int unsigned SEQ_W = 64;

  // ESP
  localparam int unsigned ICV_BYTES = 16;
  localparam int unsigned IV_BYTES = 8;
  localparam int unsigned ESP_HDR_BYTES = 8;
  localparam int unsigned ESP_TRAILER_BYTES = 2;
  localparam int unsigned UDP_HDR_BYTES = 8;
  localparam int unsigned NATT_PORT = 4500;
  localparam int unsigned HDR_TEMPLATE_BYTES = 96;
  localparam int unsigned HDR_TEMPLATE_LEN_W = 7;

  // Memory port
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned LITE_ADDR_W = 16;
  localparam int unsigned LITE_DATA_W = 32;

  // Host memory records
  localparam int unsigned CTX_RECORD_BYTES = 1024;
  localparam int unsigned CTX_RECORD_BEATS = CTX_RECORD_BYTES / BEAT_BYTES;
  localparam int unsigned CMD_RECORD_BYTES = 128;
  localparam int unsigned CPL_RECORD_BYTES = 128;
  localparam int unsigned EVT_RECORD_BYTES = 64;

  typedef logic [TENANT_W-1:0] tenant_t;
  typedef logic [SA_W-1:0] sa_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [PKT_LEN_W-1:0] pkt_len_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [TAG_GEN_W-1:0] tag_gen_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [MSHR_W-1:0] mshr_t;
  typedef logic [AES_BLOCK_W-1:0] block_t;
  typedef logic [31:0] spi_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [127:0] ip_addr_t;

  // Direction: outbound comes from the host, inbound from the wire
  typedef enum logic {
    DIR_OUT = 1'b0,
    DIR_IN  = 1'b1
  } dir_e;

  // Suite: bit 2 is bit 4 of the suite and mode byte
  typedef enum logic [2:0] {
    SUITE_GCM128  = 3'd0,
    SUITE_GCM256  = 3'd1,
    SUITE_GMAC128 = 3'd2,
    SUITE_GMAC256 = 3'd3,
    SUITE_CHACHA  = 3'd4
  } suite_e;

  typedef enum logic [1:0] {
    MODE_TUNNEL4   = 2'd0,
    MODE_TUNNEL6   = 2'd1,
    MODE_TRANSPORT = 2'd2
  } mode_e;

  // Host ingress sideband policy
  typedef enum logic [1:0] {
    POLICY_APPLY   = 2'd0,
    POLICY_BYPASS  = 2'd1,
    POLICY_DISCARD = 2'd2
  } policy_e;

  // Tenant default for non-ESP inbound, IKE and null outbound SA
  typedef enum logic [1:0] {
    DEFAULT_BYPASS    = 2'd0,
    DEFAULT_DROP      = 2'd1,
    DEFAULT_EXCEPTION = 2'd2
  } default_e;

  // Per-packet action after classification
  typedef enum logic [2:0] {
    ACTION_APPLY     = 3'd0,
    ACTION_BYPASS    = 3'd1,
    ACTION_EXCEPTION = 3'd2,
    ACTION_DROP      = 3'd3
  } action_e;

  typedef enum logic [1:0] {
    L3_NONE = 2'd0,
    L3_IPV4 = 2'd1,
    L3_IPV6 = 2'd2
  } l3_e;

  // Frames that never become packets
  typedef enum logic [2:0] {
    INGRESS_OK        = 3'd0,
    INGRESS_MAC_ERROR = 3'd1,
    INGRESS_MALFORMED = 3'd2,
    INGRESS_WINDOW    = 3'd3,
    INGRESS_IPV4_CSUM = 3'd4,
    INGRESS_UDP_CSUM  = 3'd5,
    INGRESS_BUF_FULL  = 3'd6
  } ingress_reason_e;
  localparam int unsigned INGRESS_REASONS = 7;

  // Accepted packets that do not leave
  typedef enum logic [3:0] {
    DROP_NONE         = 4'd0,
    DROP_POLICY       = 4'd1,
    DROP_DEFAULT      = 4'd2,
    DROP_UNKNOWN_SPI  = 4'd3,
    DROP_DST_MISMATCH = 4'd4,
    DROP_OWNERSHIP    = 4'd5,
    DROP_SA_INVALID   = 4'd6,
    DROP_HARD_LIFE    = 4'd7,
    DROP_SEQ_OVERFLOW = 4'd8,
    DROP_REPLAY       = 4'd9,
    DROP_ICV          = 4'd10,
    DROP_PADDING      = 4'd11,
    DROP_FLUSHED      = 4'd12
  } drop_reason_e;
  localparam int unsigned DROP_REASONS = 13;

  // Host egress status
  typedef enum logic [3:0] {
    HOST_STATUS_DECRYPTED    = 4'd0,
    HOST_STATUS_BYPASS       = 4'd1,
    HOST_STATUS_EXC_NULL_SA  = 4'd2,
    HOST_STATUS_EXC_NON_ESP  = 4'd3,
    HOST_STATUS_EXC_IKE      = 4'd4,
    HOST_STATUS_EXC_OUTBOUND = 4'd5
  } host_status_e;

  // Stream sideband
  typedef struct packed {
    logic    sof;
    tenant_t tenant;
    sa_t     sa;
    logic    sa_valid;
    policy_e policy;
    logic    error;
  } host_in_user_t;

  typedef struct packed {
    logic    sof;
    tenant_t tenant;
  } net_out_user_t;

  typedef struct packed {
    logic    sof;
    tenant_t tenant;
    logic    error;
  } net_in_user_t;

  typedef struct packed {
    logic         sof;
    tenant_t      tenant;
    sa_t          sa;
    logic         sa_valid;
    host_status_e status;
  } host_out_user_t;

  localparam int unsigned HOST_IN_USER_W = $bits(host_in_user_t);
  localparam int unsigned NET_OUT_USER_W = $bits(net_out_user_t);
  localparam int unsigned NET_IN_USER_W = $bits(net_in_user_t);
  localparam int unsigned HOST_OUT_USER_W = $bits(host_out_user_t);

  // Sideband carried from either ingress port to the parser and writer
  typedef struct packed {
    logic    sof;
    dir_e    dir;
    tenant_t tenant;
    sa_t     sa;
    logic    sa_valid;
    policy_e policy;
    logic    error;
  } ingress_user_t;

  // Parser result, one per frame
  typedef struct packed {
    ingress_reason_e reason;
    logic [1:0]      vlan_count;
    l3_e             l3;
    offset_t         l3_offset;
    offset_t         l4_offset;
    offset_t         esp_offset;
    offset_t         payload_offset;
    offset_t         insert_offset;
    offset_t         next_header_offset;
    logic [7:0]      l4_proto;
    logic            udp_encap;
    logic            ike;
    logic            esp;
    logic            fragment;
    logic            route_unread;
    logic [15:0]     dst_adjust;
    ip_addr_t        src_addr;
    ip_addr_t        dst_addr;
    logic [15:0]     src_port;
    logic [15:0]     dst_port;
    spi_t            spi;
    logic [31:0]     seq_low;
    logic [63:0]     iv;
    logic [5:0]      dscp;
    logic [1:0]      ecn;
    logic [7:0]      ttl;
    pkt_len_t        ip_end;
  } parse_result_t;

  // Packet as stored, produced by the ingress writer at tlast
  typedef struct packed {
    page_t                   head;
    page_t                   tail;
    logic [PAGE_COUNT_W-1:0] pages;
    pkt_len_t                length;
    dir_e                    dir;
    tenant_t                 tenant;
    sa_t                     sa;
    logic                    sa_valid;
    policy_e                 policy;
  } stored_pkt_t;

  // Descriptor written at classification, read at dispatch
  typedef struct packed {
    stored_pkt_t  pkt;
    action_e      action;
    drop_reason_e drop_reason;
    host_status_e host_status;
    slot_t        slot;
    logic         version;
    l3_e          l3;
    offset_t      l3_offset;
    offset_t      l4_offset;
    offset_t      esp_offset;
    offset_t      payload_offset;
    offset_t      insert_offset;
    offset_t      next_header_offset;
    logic         udp_encap;
    logic         fragment;
    logic         route_unread;
    logic [15:0]  dst_adjust;
    default_e     tenant_default;
    pkt_len_t     frame_length;
    spi_t         spi;
    logic [31:0]  seq_low;
    logic [63:0]  iv;
    ip_addr_t     dst_addr;
    logic [5:0]   dscp;
    logic [1:0]   ecn;
    logic [7:0]   ttl;
  } pkt_desc_t;

  // Per-tenant configuration from TENANT_SET
  typedef struct packed {
    logic [WEIGHT_W-1:0]     weight;
    logic [15:0]             rate;
    logic                    rate_enable;
    logic [23:0]             burst;
    logic [PAGE_COUNT_W-1:0] buf_min_pages;
    logic                    buf_min_split;
    logic [PAGE_COUNT_W-1:0] buf_quota_pages;
    default_e                default_action;
    sa_t                     sa_base;
    logic [SA_W:0]           sa_count;
    logic [MSHR_W:0]         mshr_cap;
    logic [10:0]             occupancy_cap;
  } tenant_cfg_t;

  // SA configuration held in the context record and the crypto array
  typedef struct packed {
    logic                     valid;
    logic [31:0]              epoch;
    tenant_t                  tenant;
    dir_e                     dir;
    suite_e                   suite;
    mode_e                    mode;
    logic                     natt;
    logic                     esn;
    logic [WINDOW_SIZE_W-1:0] window;
    spi_t                     spi;
    logic [31:0]              salt;
    logic [15:0]              udp_src_port;
    logic [15:0]              udp_dst_port;
    logic [7:0]               ttl;
    logic [5:0]               dscp;
    ip_addr_t                 tunnel_src;
    ip_addr_t                 tunnel_dst;
  } sa_cfg_t;

  typedef struct packed {
    logic [63:0] bytes_soft;
    logic [63:0] bytes_hard;
    logic [63:0] packets_soft;
    logic [63:0] packets_hard;
  } life_limits_t;

  typedef struct packed {
    logic [63:0] bytes;
    logic [63:0] packets;
    logic        soft_raised;
    logic        hard_expired;
  } life_count_t;

  // Crypto context as read once per dispatch
  typedef struct packed {
    sa_cfg_t                     cfg;
    block_t [AES_ROUND_KEYS-1:0] round_keys;
    block_t [H_POWERS-1:0]       h_powers;
    life_limits_t                limits;
    logic                        deleted;
  } crypto_ctx_t;

  // Key slot contents loaded into a lane
  typedef struct packed {
    logic                        aes256;
    block_t [AES_ROUND_KEYS-1:0] round_keys;
    block_t [H_POWERS-1:0]       h_powers;
  } key_material_t;

  // Inbound replay state
  typedef struct packed {
    seq_t                  top;
    logic [WINDOW_MAX-1:0] bitmap;
  } replay_window_t;

  // Work handed to a lane at dispatch
  typedef struct packed {
    tag_t                            tag;
    page_t                           head;
    logic [PAGE_COUNT_W-1:0]         pages;
    pkt_len_t                        length;
    dir_e                            dir;
    mode_e                           mode;
    logic                            gmac;
    logic                            chacha;
    logic                            natt;
    logic                            esn;
    l3_e                             inner_l3;
    logic [KEY_SLOT_W-1:0]           key_slot;
    logic                            key_load;
    logic [95:0]                     nonce;
    spi_t                            spi;
    seq_t                            seq;
    offset_t                         strip_offset;
    offset_t                         payload_offset;
    offset_t                         next_header_offset;
    logic [7:0]                      next_header;
    logic [HDR_TEMPLATE_BYTES*8-1:0] hdr_template;
    logic [HDR_TEMPLATE_LEN_W-1:0]   hdr_len;
    offset_t                         ip_len_offset;
    offset_t                         ip_csum_offset;
    offset_t                         udp_offset;
    logic                            udp_csum_v6;
    logic [15:0]                     csum_seed;
  } lane_job_t;

  // Lane result reported to commit
  typedef struct packed {
    tag_t       tag;
    logic       icv_ok;
    logic       pad_ok;
    pkt_len_t   out_length;
    logic [7:0] next_header;
    page_t      tail;
  } lane_done_t;

  // Commit tag state entry
  typedef struct packed {
    logic         live;
    tag_gen_t     gen;
    logic         pred_done;
    logic         has_succ;
    tag_t         succ;
    logic         lane_done;
    logic         released;
    drop_reason_e drop_reason;
  } tag_state_t;

  // Counter updates at commit
  typedef struct packed {
    tenant_t      tenant;
    dir_e         dir;
    logic         sa_known;
    slot_t        slot;
    logic         sent;
    drop_reason_e drop_reason;
    pkt_len_t     length;
    pkt_len_t     out_length;
  } stat_update_t;

  // Commands
  typedef enum logic [7:0] {
    OP_NOP        = 8'h00,
    OP_SA_ADD     = 8'h01,
    OP_SA_UPDATE  = 8'h02,
    OP_SA_DELETE  = 8'h03,
    OP_TENANT_SET = 8'h04,
    OP_STATS_READ = 8'h05,
    OP_FLUSH      = 8'h06
  } opcode_e;

  typedef enum logic [7:0] {
    STATUS_OK          = 8'h00,
    STATUS_OWNERSHIP   = 8'h01,
    STATUS_TABLE_FULL  = 8'h02,
    STATUS_DUP_SPI     = 8'h03,
    STATUS_BAD_FIELD   = 8'h04,
    STATUS_BAD_CONFIG  = 8'h05,
    STATUS_NO_SA       = 8'h06,
    STATUS_BAD_OPCODE  = 8'h07,
    STATUS_MEM_ERROR   = 8'h08,
    STATUS_UNSUPPORTED = 8'h09
  } cmd_status_e;

  // Command record byte offsets
  localparam int unsigned CMD_OFF_OPCODE = 0;
  localparam int unsigned CMD_OFF_FLAGS = 1;
  localparam int unsigned CMD_OFF_TENANT = 2;
  localparam int unsigned CMD_OFF_SUITE_MODE = 3;
  localparam int unsigned CMD_OFF_COOKIE = 4;
  localparam int unsigned CMD_OFF_SA = 8;
  localparam int unsigned CMD_OFF_WINDOW = 10;
  localparam int unsigned CMD_OFF_SPI = 12;
  localparam int unsigned CMD_OFF_KEY = 16;
  localparam int unsigned CMD_OFF_SALT = 48;
  localparam int unsigned CMD_OFF_UDP_SRC = 52;
  localparam int unsigned CMD_OFF_UDP_DST = 54;
  localparam int unsigned CMD_OFF_LIFE_BYTES_SOFT = 56;
  localparam int unsigned CMD_OFF_LIFE_BYTES_HARD = 64;
  localparam int unsigned CMD_OFF_LIFE_PKTS_SOFT = 72;
  localparam int unsigned CMD_OFF_LIFE_PKTS_HARD = 80;
  localparam int unsigned CMD_OFF_TUNNEL_SRC = 88;
  localparam int unsigned CMD_OFF_TUNNEL_DST = 104;
  localparam int unsigned CMD_OFF_TTL = 120;
  localparam int unsigned CMD_OFF_DSCP = 121;

  // Command flags byte
  localparam int unsigned CMD_FLAG_DIR_IN = 0;
  localparam int unsigned CMD_FLAG_NATT = 1;
  localparam int unsigned CMD_FLAG_ESN = 2;
  localparam int unsigned CMD_FLAG_BY_TENANT = 3;

  // TENANT_SET record byte offsets
  localparam int unsigned TCMD_OFF_WEIGHT = 8;
  localparam int unsigned TCMD_OFF_DEFAULT = 9;
  localparam int unsigned TCMD_OFF_RATE_ENABLE = 10;
  localparam int unsigned TCMD_OFF_MSHR_CAP = 11;
  localparam int unsigned TCMD_OFF_RATE = 12;
  localparam int unsigned TCMD_OFF_BURST = 16;
  localparam int unsigned TCMD_OFF_BUF_MIN = 20;
  localparam int unsigned TCMD_OFF_BUF_QUOTA = 24;
  localparam int unsigned TCMD_OFF_SA_BASE = 28;
  localparam int unsigned TCMD_OFF_SA_COUNT = 30;
  localparam int unsigned TCMD_OFF_OCCUPANCY_CAP = 32;

  // TENANT_SET buf_min word
  localparam int unsigned TCMD_BUF_MIN_SPLIT_BIT = 16;

  // Completion record byte offsets
  localparam int unsigned CPL_OFF_OPCODE = 0;
  localparam int unsigned CPL_OFF_STATUS = 1;
  localparam int unsigned CPL_OFF_TENANT = 2;
  localparam int unsigned CPL_OFF_VALID = 3;
  localparam int unsigned CPL_OFF_COOKIE = 4;
  localparam int unsigned CPL_OFF_SA = 8;
  localparam int unsigned CPL_OFF_COUNTERS = 16;

  // Events
  typedef enum logic [7:0] {
    EVT_NULL_SA      = 8'h01,
    EVT_SOFT_LIFE    = 8'h02,
    EVT_HARD_LIFE    = 8'h03,
    EVT_SEQ_OVERFLOW = 8'h04,
    EVT_DROP_SUMMARY = 8'h05,
    EVT_EVENTS_LOST  = 8'h06,
    EVT_MEM_ERROR    = 8'h07
  } event_type_e;

  // Access named by a memory error event
  typedef enum logic [3:0] {
    MEM_ACCESS_NONE       = 4'd0,
    MEM_ACCESS_FILL       = 4'd1,
    MEM_ACCESS_LEASE      = 4'd2,
    MEM_ACCESS_WRITE_BACK = 4'd3
  } mem_access_e;

  typedef struct packed {
    event_type_e  kind;
    tenant_t      tenant;
    sa_t          sa;
    logic [7:0]   l4_proto;
    logic [15:0]  src_port;
    logic [15:0]  dst_port;
    ip_addr_t     src_addr;
    ip_addr_t     dst_addr;
    logic [31:0]  count;
    drop_reason_e reason;
    mem_access_e  access;
  } event_t;

  // Event record byte offsets
  localparam int unsigned EVT_OFF_TYPE = 0;
  localparam int unsigned EVT_OFF_TENANT = 1;
  localparam int unsigned EVT_OFF_SA = 2;
  localparam int unsigned EVT_OFF_PROTO = 4;
  localparam int unsigned EVT_OFF_REASON = 5;
  localparam int unsigned EVT_OFF_SRC_PORT = 6;
  localparam int unsigned EVT_OFF_DST_PORT = 8;
  localparam int unsigned EVT_OFF_COUNT = 12;
  localparam int unsigned EVT_OFF_SRC_ADDR = 16;
  localparam int unsigned EVT_OFF_DST_ADDR = 32;

  // Context record byte offsets (1 KiB per SA index)
  localparam int unsigned CTX_OFF_VALID = 0;
  localparam int unsigned CTX_OFF_TENANT = 1;
  localparam int unsigned CTX_OFF_FLAGS = 2;
  localparam int unsigned CTX_OFF_SUITE_MODE = 3;
  localparam int unsigned CTX_OFF_EPOCH = 4;
  localparam int unsigned CTX_OFF_SPI = 8;
  localparam int unsigned CTX_OFF_SALT = 12;
  localparam int unsigned CTX_OFF_WINDOW = 16;
  localparam int unsigned CTX_OFF_UDP_SRC = 18;
  localparam int unsigned CTX_OFF_UDP_DST = 20;
  localparam int unsigned CTX_OFF_TTL = 22;
  localparam int unsigned CTX_OFF_DSCP = 23;
  localparam int unsigned CTX_OFF_TUNNEL_SRC = 32;
  localparam int unsigned CTX_OFF_TUNNEL_DST = 48;
  localparam int unsigned CTX_OFF_KEY = 64;
  localparam int unsigned CTX_OFF_ROUND_KEYS = 128;
  localparam int unsigned CTX_OFF_H_POWERS = 384;
  localparam int unsigned CTX_OFF_LIFE_LIMITS = 448;
  localparam int unsigned CTX_OFF_LIFE_COUNT = 480;
  localparam int unsigned CTX_OFF_SEQ_LEASE = 504;
  localparam int unsigned CTX_OFF_WINDOW_TOP = 512;
  localparam int unsigned CTX_OFF_WINDOW_BITMAP = 576;
  localparam int unsigned CTX_OFF_STATS = 704;
  localparam int unsigned CTX_FLAG_DIR_IN = 0;
  localparam int unsigned CTX_FLAG_NATT = 1;
  localparam int unsigned CTX_FLAG_ESN = 2;
  localparam int unsigned CTX_FLAG_DELETED = 3;
  localparam int unsigned CTX_FLAG_HARD_EXPIRED = 4;
  localparam int unsigned CTX_FLAG_SOFT_RAISED = 5;

  // Register map (byte offsets on the AXI4-Lite port)
  localparam logic [LITE_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [LITE_ADDR_W-1:0] REG_CONTROL = 16'h0004;
  localparam logic [LITE_ADDR_W-1:0] REG_STATUS = 16'h0008;
  localparam logic [LITE_ADDR_W-1:0] REG_CMD_BASE_LO = 16'h0010;
  localparam logic [LITE_ADDR_W-1:0] REG_CMD_BASE_HI = 16'h0014;
  localparam logic [LITE_ADDR_W-1:0] REG_CMD_SIZE = 16'h0018;
  localparam logic [LITE_ADDR_W-1:0] REG_CMD_PROD = 16'h001C;
  localparam logic [LITE_ADDR_W-1:0] REG_CMD_CONS = 16'h0020;
  localparam logic [LITE_ADDR_W-1:0] REG_CPL_BASE_LO = 16'h0030;
  localparam logic [LITE_ADDR_W-1:0] REG_CPL_BASE_HI = 16'h0034;
  localparam logic [LITE_ADDR_W-1:0] REG_CPL_SIZE = 16'h0038;
  localparam logic [LITE_ADDR_W-1:0] REG_CPL_PROD = 16'h003C;
  localparam logic [LITE_ADDR_W-1:0] REG_CPL_CONS = 16'h0040;
  localparam logic [LITE_ADDR_W-1:0] REG_EVT_BASE_LO = 16'h0050;
  localparam logic [LITE_ADDR_W-1:0] REG_EVT_BASE_HI = 16'h0054;
  localparam logic [LITE_ADDR_W-1:0] REG_EVT_SIZE = 16'h0058;
  localparam logic [LITE_ADDR_W-1:0] REG_EVT_PROD = 16'h005C;
  localparam logic [LITE_ADDR_W-1:0] REG_EVT_CONS = 16'h0060;
  localparam logic [LITE_ADDR_W-1:0] REG_CTX_BASE_LO = 16'h0070;
  localparam logic [LITE_ADDR_W-1:0] REG_CTX_BASE_HI = 16'h0074;
  localparam logic [LITE_ADDR_W-1:0] REG_CTX_EPOCH = 16'h0078;
  localparam logic [LITE_ADDR_W-1:0] REG_MSI_ADDR_LO = 16'h0080;
  localparam logic [LITE_ADDR_W-1:0] REG_MSI_ADDR_HI = 16'h0084;
  localparam logic [LITE_ADDR_W-1:0] REG_MSI_DATA = 16'h0088;
  localparam logic [LITE_ADDR_W-1:0] REG_EVT_COAL_COUNT = 16'h008C;
  localparam logic [LITE_ADDR_W-1:0] REG_EVT_COAL_TIMER = 16'h0090;
  localparam logic [LITE_ADDR_W-1:0] REG_INFLIGHT_OUT = 16'h00A0;
  localparam logic [LITE_ADDR_W-1:0] REG_INFLIGHT_IN = 16'h00A4;
  localparam logic [LITE_ADDR_W-1:0] REG_DRR_QUANTUM = 16'h00A8;
  localparam logic [LITE_ADDR_W-1:0] REG_COLD_TIME = 16'h00AC;
  localparam logic [LITE_ADDR_W-1:0] REG_SEQ_LEASE = 16'h00B0;
  localparam logic [LITE_ADDR_W-1:0] REG_SET_WAY_LIMIT = 16'h00B4;
  localparam logic [LITE_ADDR_W-1:0] REG_RESERVE_OUT = 16'h00B8;
  localparam logic [LITE_ADDR_W-1:0] REG_RESERVE_IN = 16'h00BC;
  localparam logic [LITE_ADDR_W-1:0] REG_EVENTS_LOST = 16'h0100;
  localparam logic [LITE_ADDR_W-1:0] REG_INGRESS_COUNT_OUT = 16'h0200;
  localparam logic [LITE_ADDR_W-1:0] REG_INGRESS_COUNT_IN = 16'h0240;
  localparam logic [LITE_ADDR_W-1:0] REG_ACCESS_COUNT = 16'h0300;

  // Register reset values
  localparam logic [31:0] ID_VALUE = 32'h4d43_5801;
  localparam logic [31:0] INFLIGHT_RESET = 32'd32768;
  localparam logic [31:0] DRR_QUANTUM_RESET = 32'd1024;
  localparam logic [31:0] COLD_TIME_RESET = 32'd65536;
  localparam logic [31:0] SEQ_LEASE_RESET = 32'd65536;
  localparam logic [31:0] SET_WAY_LIMIT_RESET = 32'd4;
  localparam logic [31:0] RESERVE_RESET = 32'd32;
  localparam logic [31:0] EVT_COAL_COUNT_RESET = 32'd8;
  localparam logic [31:0] EVT_COAL_TIMER_RESET = 32'd4096;

  // Control register bits
  localparam int unsigned CONTROL_ENABLE = 0;
  localparam int unsigned CONTROL_MSI_ENABLE = 1;

  // Global configuration from the register file
  typedef struct packed {
    logic                    enable;
    logic                    msi_enable;
    logic [AXI_ADDR_W-1:0]   cmd_base;
    logic [4:0]              cmd_size_log2;
    logic [AXI_ADDR_W-1:0]   cpl_base;
    logic [4:0]              cpl_size_log2;
    logic [AXI_ADDR_W-1:0]   evt_base;
    logic [4:0]              evt_size_log2;
    logic [AXI_ADDR_W-1:0]   ctx_base;
    logic [31:0]             ctx_epoch;
    logic [AXI_ADDR_W-1:0]   msi_addr;
    logic [31:0]             msi_data;
    logic [15:0]             evt_coal_count;
    logic [23:0]             evt_coal_timer;
    logic [23:0]             inflight_out;
    logic [23:0]             inflight_in;
    logic [15:0]             drr_quantum;
    logic [23:0]             cold_time;
    logic [31:0]             seq_lease;
    logic [CACHE_WAY_W:0]    set_way_limit;
    logic [PAGE_COUNT_W-1:0] reserve_out;
    logic [PAGE_COUNT_W-1:0] reserve_in;
  } global_cfg_t;

  // Memory clients on the AXI master
  typedef enum logic [2:0] {
    MEM_CLIENT_FILL  = 3'd0,
    MEM_CLIENT_WB    = 3'd1,
    MEM_CLIENT_CMD   = 3'd2,
    MEM_CLIENT_EVENT = 3'd3,
    MEM_CLIENT_LEASE = 3'd4
  } mem_client_e;
  localparam int unsigned MEM_CLIENTS = 5;

  // Suite and mode byte of commands and records
  localparam int unsigned SUITE_MODE_SUITE_LSB = 0;
  localparam int unsigned SUITE_MODE_MODE_LSB = 2;
  localparam int unsigned SUITE_MODE_CHACHA_BIT = 4;

  function automatic suite_e suite_mode_suite(input logic [7:0] suite_mode);
    return suite_e'({suite_mode[SUITE_MODE_CHACHA_BIT], suite_mode[SUITE_MODE_SUITE_LSB+:2]});
  endfunction

  function automatic logic [7:0] suite_mode_byte(input suite_e suite, input mode_e mode);
    logic [7:0] value;
    value = '0;
    value[SUITE_MODE_SUITE_LSB+:2] = suite[1:0];
    value[SUITE_MODE_MODE_LSB+:2] = mode;
    value[SUITE_MODE_CHACHA_BIT] = suite[2];
    return value;
  endfunction

  // Status register bits
  localparam int unsigned STATUS_BIT_IDLE = 0;
  localparam int unsigned STATUS_BIT_CMD_BUSY = 1;
  localparam int unsigned STATUS_BIT_MEM_ERROR = 2;
  localparam int unsigned STATUS_BIT_READY = 3;

  // Access counters at REG_ACCESS_COUNT + 4 * index
  localparam int unsigned ACCESS_CYCLES = 0;
  localparam int unsigned ACCESS_BANK_READS = 1;
  localparam int unsigned ACCESS_BANK_WRITES = 2;
  localparam int unsigned ACCESS_WINDOW = 3;
  localparam int unsigned ACCESS_SEQ_READS = 4;
  localparam int unsigned ACCESS_SEQ_WRITES = 5;
  localparam int unsigned ACCESS_DESC_READS = 6;
  localparam int unsigned ACCESS_DESC_WRITES = 7;
  localparam int unsigned ACCESS_LIFETIME = 8;
  localparam int unsigned ACCESS_SA_STATS = 9;
  localparam int unsigned ACCESS_CRYPTO_READS = 10;
  localparam int unsigned ACCESS_COUNTERS = 11;

  // Counter layout of STATS_READ completions and the record's statistics area
  localparam int unsigned COUNTERS = 14;
  localparam int unsigned COUNTER_PACKETS = 0;
  localparam int unsigned COUNTER_BYTES = 1;
  localparam int unsigned COUNTER_DROP_FIRST = 2;

  // Time from reset to STATUS.READY at most
  localparam int unsigned READY_CLEAR_CYCLES = 4096;

  // Unit boundary enums
  typedef enum logic [1:0] {
    LIST_QUEUE   = 2'd0,
    LIST_MSHR    = 2'd1,
    LIST_PENDING = 2'd2
  } list_kind_e;

  typedef enum logic {
    LIST_OP_SPLICE_MSHR   = 1'b0,
    LIST_OP_PENDING_RETRY = 1'b1
  } list_op_e;

  typedef enum logic [2:0] {
    CACHE_OP_LOCK    = 3'd0,
    CACHE_OP_INSTALL = 3'd1,
    CACHE_OP_UPDATE  = 3'd2,
    CACHE_OP_DELETE  = 3'd3,
    CACHE_OP_UNLOCK  = 3'd4,
    CACHE_OP_FLUSH   = 3'd5,
    CACHE_OP_DRAIN   = 3'd6
  } cache_op_e;

  typedef enum logic [1:0] {
    DEST_NET  = 2'd0,
    DEST_HOST = 2'd1,
    DEST_NONE = 2'd2
  } dest_e;

  // Bank and page helpers
  // Each helper reads only the page bits that select a bank, so the rest are unused by design.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BANK_W-1:0] page_first_bank(input page_t page);
    return {page[0], page[1]};
  endfunction

  function automatic logic [BANK_W-1:0] cell_bank(input page_t page, input logic second_cell);
    return {page[0], page[1] ^ second_cell};
  endfunction

  function automatic logic [BANK_ADDR_W-1:0] page_bank_addr(input page_t page);
    return page[PAGE_W-1:1];
  endfunction

  // Bank read phase: banks 0 and 2 read on even cycles
  function automatic logic bank_read_phase(input logic [BANK_W-1:0] bank, input logic cycle_odd);
    return bank[0] == cycle_odd;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [PAGE_COUNT_W-1:0] pages_for_bytes(input logic [PKT_LEN_W:0] bytes);
    return PAGE_COUNT_W'((bytes + (PKT_LEN_W + 1)'(PAGE_BYTES - 1)) >> 8);
  endfunction

endpackage
