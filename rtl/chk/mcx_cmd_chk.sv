// Checkers on the command manager

module mcx_cmd_chk
  import mcx_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               cache_req_valid,
    input logic               cache_req_ready,
    input cache_op_e          cache_req_op,
    input sa_t                cache_req_sa,
    input crypto_ctx_t        cache_req_ctx,
    input logic               cache_resp_valid,
    input cmd_status_e        cache_resp_status,
    input logic               spi_req_valid,
    input logic               spi_req_ready,
    input spi_t               spi_req_spi,
    input logic               spi_resp_valid,
    input logic               tenant_cfg_valid,
    input logic               cmd_rd_valid,
    input logic               cmd_rd_ready,
    input logic        [63:0] cmd_rd_addr,
    input logic               cpl_req_valid,
    input logic               cpl_req_ready,
    input logic        [63:0] cpl_req_addr,
    input logic               cpl_data_valid,
    input logic               cpl_data_ready,
    input logic               exec_idle,
    input logic               stats_req_valid,
    input logic               stats_req_ready,
    input logic        [18:0] stats_req,
    input logic               stats_resp_valid,
    input logic               flush_valid,
    input tenant_t            flush_tenant
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic cache_open;
  logic spi_open;
  logic stats_open;
  logic lock_open;
  logic lock_failed;

  // One request at a time on each unit port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cache_open <= 1'b0;
      spi_open   <= 1'b0;
      stats_open <= 1'b0;
    end else begin
      if (stats_req_valid && stats_req_ready) stats_open <= 1'b1;
      else if (stats_resp_valid) stats_open <= 1'b0;
      if (cache_req_valid && cache_req_ready) cache_open <= 1'b1;
      else if (cache_resp_valid) cache_open <= 1'b0;
      if (spi_req_valid && spi_req_ready) spi_open <= 1'b1;
      else if (spi_resp_valid) spi_open <= 1'b0;
    end
  end

  // A LOCK answered MEM_ERROR, until the next cache request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_open   <= 1'b0;
      lock_failed <= 1'b0;
    end else begin
      if (cache_req_valid && cache_req_ready) begin
        lock_open   <= cache_req_op == CACHE_OP_LOCK;
        lock_failed <= 1'b0;
      end else if (cache_resp_valid) begin
        lock_open   <= 1'b0;
        lock_failed <= lock_open && cache_resp_status == STATUS_MEM_ERROR;
      end
    end
  end

  mcx_valid_ready_chk #(
      .WIDTH($bits(cache_op_e) + SA_W)
  ) u_cache_req_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(cache_req_valid),
      .ready(cache_req_ready),
      .payload({cache_req_op, cache_req_sa})
  );

  mcx_valid_ready_chk #(
      .WIDTH(32)
  ) u_spi_req_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(spi_req_valid),
      .ready(spi_req_ready),
      .payload(spi_req_spi)
  );

  mcx_valid_ready_chk #(
      .WIDTH(64)
  ) u_fetch_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(cmd_rd_valid),
      .ready(cmd_rd_ready),
      .payload(cmd_rd_addr)
  );

  mcx_valid_ready_chk #(
      .WIDTH(64)
  ) u_cpl_req_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(cpl_req_valid),
      .ready(cpl_req_ready),
      .payload(cpl_req_addr)
  );

  mcx_valid_ready_chk #(
      .WIDTH(19)
  ) u_stats_req_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid(stats_req_valid),
      .ready(stats_req_ready),
      .payload(stats_req)
  );

  a_stats_one :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && stats_open |-> !stats_req_valid)
  else $error("counter read while another is open");

  a_stats_resp :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && stats_resp_valid |-> stats_open)
  else $error("counter response with no read open");

  a_flush_tenant_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && flush_valid && $past(
      flush_valid
  ) |-> flush_tenant == $past(
      flush_tenant
  ))
  else $error("flush tenant changed while the request was held");

  a_cache_flush_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rst_n && cache_req_valid && cache_req_op == CACHE_OP_FLUSH |-> flush_valid)
  else $error("cache flush outside a held flush request");

  a_cpl_data_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rst_n && cpl_data_valid && !cpl_data_ready |=> cpl_data_valid)
  else $error("completion data withdrawn before it was taken");

  a_cache_one :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && cache_open |-> !cache_req_valid)
  else $error("cache request while another is open");

  a_cache_resp :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && cache_resp_valid |-> cache_open)
  else $error("cache response with no request open");

  a_spi_one :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && spi_open |-> !spi_req_valid)
  else $error("SPI request while another is open");

  a_spi_resp :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && spi_resp_valid |-> spi_open)
  else $error("SPI response with no request open");

  a_tenant_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && tenant_cfg_valid |=> !tenant_cfg_valid)
  else $error("tenant broadcast longer than one cycle");

  a_failed_lock_unlocks :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rst_n && lock_failed && cache_req_valid |-> cache_req_op == CACHE_OP_UNLOCK)
  else $error("a command goes on after its LOCK failed on a memory error");

  a_failed_lock_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rst_n && lock_failed |-> !spi_req_valid && !stats_req_valid && !flush_valid)
  else $error("SPI, counter or flush request after a LOCK failed on a memory error");

  a_chacha_raw_key :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rst_n && cache_req_valid && cache_req_op inside {CACHE_OP_INSTALL, CACHE_OP_UPDATE} &&
      cache_req_ctx.cfg.suite == SUITE_CHACHA |->
      cache_req_ctx.round_keys[AES_ROUND_KEYS-1:2] == '0 && cache_req_ctx.h_powers == '0)
  else $error("ChaCha20 context written with round keys or H powers of a key schedule");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rst_n && exec_idle |-> !cache_req_valid && !spi_req_valid && !stats_req_valid && !flush_valid)
  else $error("unit request with no command in progress");

endmodule

bind mcx_cmd_mgr mcx_cmd_chk u_cmd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cache_req_valid(cache.req_valid),
    .cache_req_ready(cache.req_ready),
    .cache_req_op(cache.req_op),
    .cache_req_sa(cache.req_sa),
    .cache_req_ctx(cache.req_ctx),
    .cache_resp_valid(cache.resp_valid),
    .cache_resp_status(cache.resp_status),
    .spi_req_valid(spi.req_valid),
    .spi_req_ready(spi.req_ready),
    .spi_req_spi(spi.req_spi),
    .spi_resp_valid(spi.resp_valid),
    .tenant_cfg_valid(tenant_cfg.valid),
    .cmd_rd_valid(cmd_rd.req_valid),
    .cmd_rd_ready(cmd_rd.req_ready),
    .cmd_rd_addr(cmd_rd.req_addr),
    .cpl_req_valid(cpl_wr.req_valid),
    .cpl_req_ready(cpl_wr.req_ready),
    .cpl_req_addr(cpl_wr.req_addr),
    .cpl_data_valid(cpl_wr.data_valid),
    .cpl_data_ready(cpl_wr.data_ready),
    .exec_idle(!exec_busy),
    .stats_req_valid(stats.req_valid),
    .stats_req_ready(stats.req_ready),
    .stats_req({stats.req_by_tenant, stats.req_slot, stats.req_tenant, stats.req_dir}),
    .stats_resp_valid(stats.resp_valid),
    .flush_valid(flush_valid),
    .flush_tenant(flush_tenant)
);
