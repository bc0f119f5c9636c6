// Context cache testbench
module tb_mcx_sa_cache;

  import mcx_pkg::*;

  localparam logic [31:0] Epoch = 32'h0000_5a01;
  localparam logic [63:0] CtxBase = 64'h0010_0000;
  localparam int unsigned WatchdogCycles = 400000;

  logic clk = 1'b0;
  logic rst_n;
  logic [31:0] ctx_epoch;
  logic [23:0] cold_time;
  logic [CACHE_WAY_W:0] set_way_limit;
  logic [TENANTS-1:0][DIRS-1:0][15:0] looked_up_count;

  mcx_desc_if lookup ();
  mcx_desc_if retry ();
  mcx_enq_if enq ();
  mcx_list_op_if list_op ();
  mcx_unpin_if unpin ();
  mcx_ctx_rd_if dispatch ();
  mcx_cache_cmd_if cmd ();
  mcx_tenant_cfg_if tenant_cfg ();
  mcx_mem_rd_if fill_mem ();
  mcx_mem_wr_if wb_mem ();
  mcx_slot_fill_if slot_fill ();
  mcx_slot_wb_if slot_wb ();
  mcx_event_if events ();

  always #1 clk = !clk;

  mcx_sa_cache dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_base(CtxBase),
      .ctx_epoch(ctx_epoch),
      .cold_time(cold_time),
      .set_way_limit(set_way_limit),
      .lookup(lookup),
      .retry(retry),
      .enq(enq),
      .list_op(list_op),
      .unpin(unpin),
      .dispatch(dispatch),
      .cmd(cmd),
      .tenant_cfg(tenant_cfg),
      .fill_mem(fill_mem),
      .wb_mem(wb_mem),
      .slot_fill(slot_fill),
      .slot_wb(slot_wb),
      .events(events),
      .looked_up_count(looked_up_count)
  );

  tb_cache_env env (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_epoch(ctx_epoch),
      .cold_time(cold_time),
      .set_way_limit(set_way_limit),
      .lookup(lookup),
      .retry(retry),
      .enq(enq),
      .list_op(list_op),
      .unpin(unpin),
      .dispatch(dispatch),
      .cmd(cmd),
      .tenant_cfg(tenant_cfg),
      .fill_mem(fill_mem),
      .wb_mem(wb_mem),
      .slot_fill(slot_fill),
      .slot_wb(slot_wb),
      .events(events),
      .looked_up_count(looked_up_count)
  );

endmodule
