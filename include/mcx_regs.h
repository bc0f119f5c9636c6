/* Maceio-IPsec registers and records */

#ifndef MCX_REGS_H
#define MCX_REGS_H

#include <stddef.h>
#include <stdint.h>

/* Register offsets */
#define MCX_REG_ID                0x000u
#define MCX_REG_CONTROL           0x004u
#define MCX_REG_STATUS            0x008u
#define MCX_REG_CMD_BASE_LO       0x010u
#define MCX_REG_CMD_BASE_HI       0x014u
#define MCX_REG_CMD_SIZE          0x018u
#define MCX_REG_CMD_PROD          0x01Cu
#define MCX_REG_CMD_CONS          0x020u
#define MCX_REG_CPL_BASE_LO       0x030u
#define MCX_REG_CPL_BASE_HI       0x034u
#define MCX_REG_CPL_SIZE          0x038u
#define MCX_REG_CPL_PROD          0x03Cu
#define MCX_REG_CPL_CONS          0x040u
#define MCX_REG_EVT_BASE_LO       0x050u
#define MCX_REG_EVT_BASE_HI       0x054u
#define MCX_REG_EVT_SIZE          0x058u
#define MCX_REG_EVT_PROD          0x05Cu
#define MCX_REG_EVT_CONS          0x060u
#define MCX_REG_CTX_BASE_LO       0x070u
#define MCX_REG_CTX_BASE_HI       0x074u
#define MCX_REG_CTX_EPOCH         0x078u
#define MCX_REG_MSI_ADDR_LO       0x080u
#define MCX_REG_MSI_ADDR_HI       0x084u
#define MCX_REG_MSI_DATA          0x088u
#define MCX_REG_EVT_COAL_COUNT    0x08Cu
#define MCX_REG_EVT_COAL_TIMER    0x090u
#define MCX_REG_INFLIGHT_OUT      0x0A0u
#define MCX_REG_INFLIGHT_IN       0x0A4u
#define MCX_REG_DRR_QUANTUM       0x0A8u
#define MCX_REG_COLD_TIME         0x0ACu
#define MCX_REG_SEQ_LEASE         0x0B0u
#define MCX_REG_SET_WAY_LIMIT     0x0B4u
#define MCX_REG_RESERVE_OUT       0x0B8u
#define MCX_REG_RESERVE_IN        0x0BCu
#define MCX_REG_EVENTS_LOST       0x100u
#define MCX_REG_INGRESS_COUNT_OUT 0x200u
#define MCX_REG_INGRESS_COUNT_IN  0x240u
#define MCX_REG_ACCESS_COUNT      0x300u

/* 64-bit counters, low word first */
#define MCX_REG_INGRESS_OUT_LO(reason) (MCX_REG_INGRESS_COUNT_OUT + 8u * (reason))
#define MCX_REG_INGRESS_IN_LO(reason)  (MCX_REG_INGRESS_COUNT_IN + 8u * (reason))
#define MCX_REG_ACCESS(index)          (MCX_REG_ACCESS_COUNT + 4u * (index))

/* Register fields */
#define MCX_CONTROL_ENABLE        (1u << 0)
#define MCX_CONTROL_MSI_ENABLE    (1u << 1)
#define MCX_STATUS_REG_IDLE       (1u << 0)
#define MCX_STATUS_REG_CMD_BUSY   (1u << 1)
#define MCX_STATUS_REG_MEM_ERROR  (1u << 2)
#define MCX_STATUS_REG_READY      (1u << 3)
#define MCX_RING_SIZE_MASK        0x1Fu
#define MCX_RING_SIZE_MAX         16u
#define MCX_EVT_COAL_COUNT_MASK   0xFFFFu
#define MCX_EVT_COAL_TIMER_MASK   0xFFFFFFu
#define MCX_INFLIGHT_MASK         0xFFFFFFu
#define MCX_DRR_QUANTUM_MASK      0xFFFFu
#define MCX_COLD_TIME_MASK        0xFFFFFFu
#define MCX_SET_WAY_LIMIT_MASK    0xFu
#define MCX_RESERVE_MASK          0x7FFu

/* Reset values */
#define MCX_ID_VALUE              0x4D435801u
#define MCX_STATUS_RESET          MCX_STATUS_REG_IDLE
#define MCX_INFLIGHT_RESET        32768u
#define MCX_DRR_QUANTUM_RESET     1024u
#define MCX_COLD_TIME_RESET       65536u
#define MCX_SEQ_LEASE_RESET       65536u
#define MCX_SET_WAY_LIMIT_RESET   4u
#define MCX_RESERVE_RESET         32u
#define MCX_EVT_COAL_COUNT_RESET  8u
#define MCX_EVT_COAL_TIMER_RESET  4096u

/* Access counter indices */
enum mcx_access_index {
  MCX_ACCESS_CYCLES = 0,
  MCX_ACCESS_BANK_READ = 1,
  MCX_ACCESS_BANK_WRITE = 2,
  MCX_ACCESS_WINDOW = 3,
  MCX_ACCESS_SEQ_READ = 4,
  MCX_ACCESS_SEQ_WRITE = 5,
  MCX_ACCESS_DESC_READ = 6,
  MCX_ACCESS_DESC_WRITE = 7,
  MCX_ACCESS_LIFETIME = 8,
  MCX_ACCESS_SA_STATS = 9,
  MCX_ACCESS_CRYPTO_READ = 10
};

/* Sizes */
#define MCX_TENANTS               64u
#define MCX_SA_COUNT              16384u
#define MCX_PAGES                 1024u
#define MCX_PAGE_BYTES            256u
#define MCX_MSHRS                 32u
#define MCX_TAGS                  256u
#define MCX_WINDOW_MIN            32u
#define MCX_WINDOW_MAX            1024u
#define MCX_MAX_FRAME_BYTES       9216u
#define MCX_PARSE_WINDOW_BYTES    256u
#define MCX_SPI_MIN               256u
#define MCX_CMD_RECORD_BYTES      128u
#define MCX_CPL_RECORD_BYTES      128u
#define MCX_EVT_RECORD_BYTES      64u
#define MCX_CTX_RECORD_BYTES      1024u

/* Stream sideband bit positions */
#define MCX_HOST_IN_USER_W        25u
#define MCX_HOST_IN_SOF           24u
#define MCX_HOST_IN_TENANT_LSB    18u
#define MCX_HOST_IN_SA_LSB        4u
#define MCX_HOST_IN_SA_VALID      3u
#define MCX_HOST_IN_POLICY_LSB    1u
#define MCX_HOST_IN_ERROR         0u
#define MCX_NET_OUT_USER_W        7u
#define MCX_NET_OUT_SOF           6u
#define MCX_NET_OUT_TENANT_LSB    0u
#define MCX_NET_IN_USER_W         8u
#define MCX_NET_IN_SOF            7u
#define MCX_NET_IN_TENANT_LSB     1u
#define MCX_NET_IN_ERROR          0u
#define MCX_HOST_OUT_USER_W       26u
#define MCX_HOST_OUT_SOF          25u
#define MCX_HOST_OUT_TENANT_LSB   19u
#define MCX_HOST_OUT_SA_LSB       5u
#define MCX_HOST_OUT_SA_VALID     4u
#define MCX_HOST_OUT_STATUS_LSB   0u

enum mcx_policy {
  MCX_POLICY_APPLY = 0,
  MCX_POLICY_BYPASS = 1,
  MCX_POLICY_DISCARD = 2
};

enum mcx_host_status {
  MCX_HOST_STATUS_DECRYPTED = 0,
  MCX_HOST_STATUS_BYPASS = 1,
  MCX_HOST_STATUS_EXC_NULL_SA = 2,
  MCX_HOST_STATUS_EXC_NON_ESP = 3,
  MCX_HOST_STATUS_EXC_IKE = 4,
  MCX_HOST_STATUS_EXC_OUTBOUND = 5
};

/* Accounting */
enum mcx_ingress_reason {
  MCX_INGRESS_OK = 0,
  MCX_INGRESS_MAC_ERROR = 1,
  MCX_INGRESS_MALFORMED = 2,
  MCX_INGRESS_WINDOW = 3,
  MCX_INGRESS_IPV4_CSUM = 4,
  MCX_INGRESS_UDP_CSUM = 5,
  MCX_INGRESS_BUF_FULL = 6,
  MCX_INGRESS_REASONS = 7
};

enum mcx_drop_reason {
  MCX_DROP_NONE = 0,
  MCX_DROP_POLICY = 1,
  MCX_DROP_DEFAULT = 2,
  MCX_DROP_UNKNOWN_SPI = 3,
  MCX_DROP_DST_MISMATCH = 4,
  MCX_DROP_OWNERSHIP = 5,
  MCX_DROP_SA_INVALID = 6,
  MCX_DROP_HARD_LIFE = 7,
  MCX_DROP_SEQ_OVERFLOW = 8,
  MCX_DROP_REPLAY = 9,
  MCX_DROP_ICV = 10,
  MCX_DROP_PADDING = 11,
  MCX_DROP_FLUSHED = 12,
  MCX_DROP_REASONS = 13
};

/* Commands */
enum mcx_opcode {
  MCX_OP_NOP = 0x00,
  MCX_OP_SA_ADD = 0x01,
  MCX_OP_SA_UPDATE = 0x02,
  MCX_OP_SA_DELETE = 0x03,
  MCX_OP_TENANT_SET = 0x04,
  MCX_OP_STATS_READ = 0x05,
  MCX_OP_FLUSH = 0x06
};

enum mcx_cmd_status {
  MCX_STATUS_OK = 0x00,
  MCX_STATUS_OWNERSHIP = 0x01,
  MCX_STATUS_TABLE_FULL = 0x02,
  MCX_STATUS_DUP_SPI = 0x03,
  MCX_STATUS_BAD_FIELD = 0x04,
  MCX_STATUS_BAD_CONFIG = 0x05,
  MCX_STATUS_NO_SA = 0x06,
  MCX_STATUS_BAD_OPCODE = 0x07,
  MCX_STATUS_MEM_ERROR = 0x08,
  MCX_STATUS_UNSUPPORTED = 0x09
};

enum mcx_suite {
  MCX_SUITE_GCM128 = 0,
  MCX_SUITE_GCM256 = 1,
  MCX_SUITE_GMAC128 = 2,
  MCX_SUITE_GMAC256 = 3,
  MCX_SUITE_CHACHA20_POLY1305 = 4
};

enum mcx_mode {
  MCX_MODE_TUNNEL4 = 0,
  MCX_MODE_TUNNEL6 = 1,
  MCX_MODE_TRANSPORT = 2
};

enum mcx_default {
  MCX_DEFAULT_BYPASS = 0,
  MCX_DEFAULT_DROP = 1,
  MCX_DEFAULT_EXCEPTION = 2
};

/* Suite code bit 2 is bit 4 of the suite_mode byte */
#define MCX_SUITE_MODE(suite, mode) \
  ((uint8_t)((((suite) & 0x4u) << 2) | ((mode) << 2) | ((suite) & 0x3u)))
#define MCX_SUITE_OF(suite_mode)    ((((suite_mode) >> 2) & 0x4u) | ((suite_mode) & 0x3u))
#define MCX_MODE_OF(suite_mode)     (((suite_mode) >> 2) & 0x3u)

#define MCX_CMD_FLAG_DIR_IN       (1u << 0)
#define MCX_CMD_FLAG_NATT         (1u << 1)
#define MCX_CMD_FLAG_ESN          (1u << 2)
#define MCX_CMD_FLAG_BY_TENANT    (1u << 3)

/* TENANT_SET buf_min word */
#define MCX_BUF_MIN_PAGES_MASK    0x7FFu
#define MCX_BUF_MIN_SPLIT         (1u << 16)

/* SA_ADD, SA_UPDATE, SA_DELETE, STATS_READ, FLUSH */
struct mcx_cmd {
  uint8_t opcode;
  uint8_t flags;
  uint8_t tenant;
  uint8_t suite_mode;
  uint32_t cookie;
  uint16_t sa;
  uint16_t window;
  uint32_t spi;
  uint8_t key[32];
  uint8_t salt[4];
  uint16_t udp_src;
  uint16_t udp_dst;
  uint64_t life_bytes_soft;
  uint64_t life_bytes_hard;
  uint64_t life_pkts_soft;
  uint64_t life_pkts_hard;
  uint8_t tunnel_src[16];
  uint8_t tunnel_dst[16];
  uint8_t ttl;
  uint8_t dscp;
  uint8_t reserved[6];
};

/* TENANT_SET */
struct mcx_tenant_cmd {
  uint8_t opcode;
  uint8_t flags;
  uint8_t tenant;
  uint8_t reserved0;
  uint32_t cookie;
  uint8_t weight;
  uint8_t default_action;
  uint8_t rate_enable;
  uint8_t mshr_cap; /* also caps the overflow lines held by the tenant's misses */
  uint32_t rate;
  uint32_t burst;
  uint32_t buf_min;
  uint32_t buf_quota;
  uint16_t sa_base;
  uint16_t sa_count;
  uint16_t occupancy_cap;
  uint8_t reserved1[94];
};

/* STATS_READ counter order */
enum mcx_counter {
  MCX_COUNTER_PACKETS = 0,
  MCX_COUNTER_BYTES = 1,
  MCX_COUNTER_DROP_FIRST = 2,
  MCX_COUNTERS = 14
};
#define MCX_COUNTER_DROP(reason) (MCX_COUNTER_DROP_FIRST + (reason) - 1)

struct mcx_cpl {
  uint8_t opcode;
  uint8_t status;
  uint8_t tenant;
  uint8_t valid;
  uint32_t cookie;
  uint16_t sa;
  uint8_t reserved[6];
  uint64_t counters[MCX_COUNTERS];
};

/* Events */
enum mcx_event_type {
  MCX_EVT_NULL_SA = 0x01,
  MCX_EVT_SOFT_LIFE = 0x02,
  MCX_EVT_HARD_LIFE = 0x03,
  MCX_EVT_SEQ_OVERFLOW = 0x04,
  MCX_EVT_DROP_SUMMARY = 0x05,
  MCX_EVT_EVENTS_LOST = 0x06,
  MCX_EVT_MEM_ERROR = 0x07
};

/* Access code in the reason byte of a MEM_ERROR event */
enum mcx_mem_access {
  MCX_MEM_ACCESS_FILL = 1,
  MCX_MEM_ACCESS_LEASE = 2,
  MCX_MEM_ACCESS_WRITE_BACK = 3
};

struct mcx_event {
  uint8_t type;
  uint8_t tenant;
  uint16_t sa;
  uint8_t proto;
  uint8_t reason;
  uint16_t src_port;
  uint16_t dst_port;
  uint8_t reserved0[2];
  uint32_t count;
  uint8_t src_addr[16];
  uint8_t dst_addr[16];
  uint8_t reserved1[16];
};

/* SA context record */
#define MCX_CTX_FLAG_DIR_IN       (1u << 0)
#define MCX_CTX_FLAG_NATT         (1u << 1)
#define MCX_CTX_FLAG_ESN          (1u << 2)
#define MCX_CTX_FLAG_DELETED      (1u << 3)
#define MCX_CTX_FLAG_HARD_EXPIRED (1u << 4)
#define MCX_CTX_FLAG_SOFT_RAISED  (1u << 5)

struct mcx_ctx {
  uint8_t valid;
  uint8_t tenant;
  uint8_t flags;
  uint8_t suite_mode;
  uint32_t epoch;
  uint32_t spi;
  uint8_t salt[4];
  uint16_t window;
  uint16_t udp_src;
  uint16_t udp_dst;
  uint8_t ttl;
  uint8_t dscp;
  uint8_t reserved0[8];
  uint8_t tunnel_src[16];
  uint8_t tunnel_dst[16];
  uint8_t key[32];
  uint8_t reserved1[32];
  uint8_t round_keys[15][16];
  uint8_t reserved2[16];
  uint8_t h_powers[4][16];
  uint64_t life_bytes_soft;
  uint64_t life_bytes_hard;
  uint64_t life_pkts_soft;
  uint64_t life_pkts_hard;
  uint64_t life_bytes;
  uint64_t life_pkts;
  uint8_t reserved3[8];
  uint64_t seq_lease;
  uint64_t window_top;
  uint8_t reserved4[56];
  uint8_t window_bitmap[128];
  uint64_t stats[MCX_COUNTERS];
  uint8_t reserved5[208];
};

/* Check record layouts */
#ifndef __cplusplus
#define MCX_CHECK_OFFSET(type, field, offset) \
  _Static_assert(offsetof(struct type, field) == (offset), #type "." #field)

_Static_assert(sizeof(struct mcx_cmd) == MCX_CMD_RECORD_BYTES, "mcx_cmd size");
_Static_assert(sizeof(struct mcx_tenant_cmd) == MCX_CMD_RECORD_BYTES, "mcx_tenant_cmd size");
_Static_assert(sizeof(struct mcx_cpl) == MCX_CPL_RECORD_BYTES, "mcx_cpl size");
_Static_assert(sizeof(struct mcx_event) == MCX_EVT_RECORD_BYTES, "mcx_event size");
_Static_assert(sizeof(struct mcx_ctx) == MCX_CTX_RECORD_BYTES, "mcx_ctx size");

MCX_CHECK_OFFSET(mcx_cmd, cookie, 4);
MCX_CHECK_OFFSET(mcx_cmd, sa, 8);
MCX_CHECK_OFFSET(mcx_cmd, window, 10);
MCX_CHECK_OFFSET(mcx_cmd, spi, 12);
MCX_CHECK_OFFSET(mcx_cmd, key, 16);
MCX_CHECK_OFFSET(mcx_cmd, salt, 48);
MCX_CHECK_OFFSET(mcx_cmd, udp_src, 52);
MCX_CHECK_OFFSET(mcx_cmd, udp_dst, 54);
MCX_CHECK_OFFSET(mcx_cmd, life_bytes_soft, 56);
MCX_CHECK_OFFSET(mcx_cmd, life_bytes_hard, 64);
MCX_CHECK_OFFSET(mcx_cmd, life_pkts_soft, 72);
MCX_CHECK_OFFSET(mcx_cmd, life_pkts_hard, 80);
MCX_CHECK_OFFSET(mcx_cmd, tunnel_src, 88);
MCX_CHECK_OFFSET(mcx_cmd, tunnel_dst, 104);
MCX_CHECK_OFFSET(mcx_cmd, ttl, 120);
MCX_CHECK_OFFSET(mcx_cmd, dscp, 121);
MCX_CHECK_OFFSET(mcx_tenant_cmd, weight, 8);
MCX_CHECK_OFFSET(mcx_tenant_cmd, default_action, 9);
MCX_CHECK_OFFSET(mcx_tenant_cmd, rate_enable, 10);
MCX_CHECK_OFFSET(mcx_tenant_cmd, mshr_cap, 11);
MCX_CHECK_OFFSET(mcx_tenant_cmd, rate, 12);
MCX_CHECK_OFFSET(mcx_tenant_cmd, burst, 16);
MCX_CHECK_OFFSET(mcx_tenant_cmd, buf_min, 20);
MCX_CHECK_OFFSET(mcx_tenant_cmd, buf_quota, 24);
MCX_CHECK_OFFSET(mcx_tenant_cmd, sa_base, 28);
MCX_CHECK_OFFSET(mcx_tenant_cmd, sa_count, 30);
MCX_CHECK_OFFSET(mcx_tenant_cmd, occupancy_cap, 32);
MCX_CHECK_OFFSET(mcx_cpl, status, 1);
MCX_CHECK_OFFSET(mcx_cpl, tenant, 2);
MCX_CHECK_OFFSET(mcx_cpl, valid, 3);
MCX_CHECK_OFFSET(mcx_cpl, cookie, 4);
MCX_CHECK_OFFSET(mcx_cpl, sa, 8);
MCX_CHECK_OFFSET(mcx_cpl, counters, 16);
MCX_CHECK_OFFSET(mcx_event, tenant, 1);
MCX_CHECK_OFFSET(mcx_event, sa, 2);
MCX_CHECK_OFFSET(mcx_event, proto, 4);
MCX_CHECK_OFFSET(mcx_event, reason, 5);
MCX_CHECK_OFFSET(mcx_event, src_port, 6);
MCX_CHECK_OFFSET(mcx_event, dst_port, 8);
MCX_CHECK_OFFSET(mcx_event, count, 12);
MCX_CHECK_OFFSET(mcx_event, src_addr, 16);
MCX_CHECK_OFFSET(mcx_event, dst_addr, 32);
MCX_CHECK_OFFSET(mcx_ctx, tenant, 1);
MCX_CHECK_OFFSET(mcx_ctx, flags, 2);
MCX_CHECK_OFFSET(mcx_ctx, suite_mode, 3);
MCX_CHECK_OFFSET(mcx_ctx, epoch, 4);
MCX_CHECK_OFFSET(mcx_ctx, spi, 8);
MCX_CHECK_OFFSET(mcx_ctx, salt, 12);
MCX_CHECK_OFFSET(mcx_ctx, window, 16);
MCX_CHECK_OFFSET(mcx_ctx, udp_src, 18);
MCX_CHECK_OFFSET(mcx_ctx, udp_dst, 20);
MCX_CHECK_OFFSET(mcx_ctx, ttl, 22);
MCX_CHECK_OFFSET(mcx_ctx, dscp, 23);
MCX_CHECK_OFFSET(mcx_ctx, tunnel_src, 32);
MCX_CHECK_OFFSET(mcx_ctx, tunnel_dst, 48);
MCX_CHECK_OFFSET(mcx_ctx, key, 64);
MCX_CHECK_OFFSET(mcx_ctx, round_keys, 128);
MCX_CHECK_OFFSET(mcx_ctx, h_powers, 384);
MCX_CHECK_OFFSET(mcx_ctx, life_bytes_soft, 448);
MCX_CHECK_OFFSET(mcx_ctx, life_bytes, 480);
MCX_CHECK_OFFSET(mcx_ctx, seq_lease, 504);
MCX_CHECK_OFFSET(mcx_ctx, window_top, 512);
MCX_CHECK_OFFSET(mcx_ctx, window_bitmap, 576);
MCX_CHECK_OFFSET(mcx_ctx, stats, 704);
#endif

#endif
