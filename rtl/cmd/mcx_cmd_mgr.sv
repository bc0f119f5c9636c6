// Command manager

module mcx_cmd_mgr
  import mcx_pkg::*;
#(
    parameter int unsigned FETCH_SLOTS = 4,
    localparam int unsigned RingIndexWidth = 17,
    localparam int unsigned CountWidth = 16
) (
    input logic clk,
    input logic rst_n,

    // Registers, of which only the ring, epoch and reserve settings are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  global_cfg_t                      cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             engine_ready,
    input  logic        [RingIndexWidth-1:0] cmd_prod,
    output logic        [RingIndexWidth-1:0] cmd_cons,
    input  logic        [RingIndexWidth-1:0] cpl_cons,
    output logic        [RingIndexWidth-1:0] cpl_prod,
    output logic                             busy,

    // Host memory
    mcx_mem_rd_if.client cmd_rd,
    mcx_mem_wr_if.client cpl_wr,

    // Unit ports
    mcx_cache_cmd_if.client  cache,
    mcx_spi_cmd_if.client    spi,
    mcx_tenant_cfg_if.source tenant_cfg,
    mcx_stats_rd_if.client   stats,

    // Tenant flush in the scheduler
    output logic    flush_valid,
    output tenant_t flush_tenant,
    input  logic    flush_drained,
    input  logic    flush_unlooked_valid,
    input  tenant_t flush_unlooked_tenant,
    input  dir_e    flush_unlooked_dir,

    // Packets admitted and looked up, per tenant and direction
    input logic [TENANTS-1:0][DIRS-1:0][CountWidth-1:0] admitted_count,
    input logic [TENANTS-1:0][DIRS-1:0][CountWidth-1:0] looked_up_count
);

  localparam int unsigned CmdWidth = 8 * CMD_RECORD_BYTES;
  localparam int unsigned CplWidth = 8 * CPL_RECORD_BYTES;

  logic cmd_valid;
  logic cmd_ready;
  logic [CmdWidth-1:0] cmd_record;
  logic cmd_error;
  logic cpl_room;
  logic cpl_valid;
  logic cpl_ready;
  logic [CplWidth-1:0] cpl_record;
  logic fetch_busy;
  logic exec_busy;
  logic cpl_busy;
  logic expand_start;
  logic expand_aes256;
  logic [255:0] key;
  logic expand_busy;
  logic expand_done;
  logic [AES_ROUND_KEYS-1:0][127:0] round_keys;
  logic hpow_start;
  logic hpow_busy;
  logic hpow_done;
  logic [H_POWERS-1:0][127:0] h_powers;

  assign busy = fetch_busy || exec_busy || cpl_busy;

  // Ring fetch
  mcx_cmd_fetch #(
      .DEPTH(FETCH_SLOTS)
  ) u_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (engine_ready),
      .ring_base     (cfg.cmd_base),
      .ring_size_log2(cfg.cmd_size_log2),
      .producer      (cmd_prod),
      .consumer      (cmd_cons),
      .busy          (fetch_busy),
      .mem           (cmd_rd),
      .record_valid  (cmd_valid),
      .record_ready  (cmd_ready),
      .record        (cmd_record),
      .record_error  (cmd_error)
  );

  // Execution, one command at a time
  mcx_cmd_exec u_exec (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctx_epoch            (cfg.ctx_epoch),
      .reserve_out          (cfg.reserve_out),
      .reserve_in           (cfg.reserve_in),
      .cmd_valid            (cmd_valid),
      .cmd_ready            (cmd_ready),
      .cmd_record           (cmd_record),
      .cmd_error            (cmd_error),
      .cpl_room             (cpl_room),
      .cpl_valid            (cpl_valid),
      .cpl_ready            (cpl_ready),
      .cpl_record           (cpl_record),
      .cache                (cache),
      .spi                  (spi),
      .tenant_cfg           (tenant_cfg),
      .stats                (stats),
      .flush_valid          (flush_valid),
      .flush_tenant         (flush_tenant),
      .flush_drained        (flush_drained),
      .flush_unlooked_valid (flush_unlooked_valid),
      .flush_unlooked_tenant(flush_unlooked_tenant),
      .flush_unlooked_dir   (flush_unlooked_dir),
      .admitted_count       (admitted_count),
      .looked_up_count      (looked_up_count),
      .expand_start         (expand_start),
      .expand_aes256        (expand_aes256),
      .key                  (key),
      .expand_busy          (expand_busy),
      .expand_done          (expand_done),
      .round_keys           (round_keys),
      .hpow_start           (hpow_start),
      .hpow_busy            (hpow_busy),
      .hpow_done            (hpow_done),
      .h_powers             (h_powers),
      .busy                 (exec_busy)
  );

  // Key schedule and hash powers of SA_ADD and SA_UPDATE
  mcx_key_expand u_key_expand (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (expand_start),
      .aes256    (expand_aes256),
      .key       (key),
      .busy      (expand_busy),
      .done      (expand_done),
      .round_keys(round_keys)
  );

  mcx_hpow u_hpow (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (hpow_start),
      .aes256    (expand_aes256),
      .round_keys(round_keys),
      .busy      (hpow_busy),
      .done      (hpow_done),
      .h_powers  (h_powers)
  );

  // Completion ring
  mcx_cmd_cpl u_cpl (
      .clk           (clk),
      .rst_n         (rst_n),
      .ring_base     (cfg.cpl_base),
      .ring_size_log2(cfg.cpl_size_log2),
      .consumer      (cpl_cons),
      .producer      (cpl_prod),
      .room          (cpl_room),
      .busy          (cpl_busy),
      .record_valid  (cpl_valid),
      .record_ready  (cpl_ready),
      .record        (cpl_record),
      .mem           (cpl_wr)
  );

endmodule
