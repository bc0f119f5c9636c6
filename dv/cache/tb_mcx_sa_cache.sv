// Context cache testbench
module tb_mcx_sa_cache #(
    // Attach the sequencing unit in place of the environment's model of it
    parameter bit SequencingUnit = 1'b0
);

  import mcx_pkg::*;

  localparam logic [31:0] Epoch = 32'h0000_5a01;
  localparam logic [63:0] CtxBase = 64'h0010_0000;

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
  logic [31:0] seq_lease;
  mcx_mem_wr_if lease_mem ();
  mcx_event_if seq_events ();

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

  // The sequencing unit sees fills and write-backs only, as no packet is numbered or committed
  if (SequencingUnit) begin : g_seq
    logic count_window;
    logic count_seq_read;
    logic count_seq_write;
    mcx_seq_dispatch_if seq_dispatch ();
    mcx_seq_commit_if seq_commit ();
    mcx_expire_if expire ();

    assign seq_dispatch.req_valid = 1'b0;
    assign seq_dispatch.req_dir = DIR_OUT;
    assign seq_dispatch.req_slot = '0;
    assign seq_dispatch.req_esn = 1'b0;
    assign seq_dispatch.req_window = '0;
    assign seq_dispatch.req_seq_low = '0;
    assign seq_dispatch.take_valid = 1'b0;
    assign seq_dispatch.take_slot = '0;
    assign seq_dispatch.take_next = '0;
    assign seq_commit.req_valid = 1'b0;
    assign seq_commit.req_slot = '0;
    assign seq_commit.req_seq = '0;
    assign seq_commit.req_window = '0;
    assign seq_commit.req_update = 1'b0;

    mcx_seq_replay u_seq (
        .clk(clk),
        .rst_n(rst_n),
        .ctx_base(CtxBase),
        .seq_lease(seq_lease),
        .dispatch(seq_dispatch),
        .commit(seq_commit),
        .fill(slot_fill),
        .wb(slot_wb),
        .lease_mem(lease_mem),
        .expire(expire),
        .events(seq_events),
        .count_window(count_window),
        .count_seq_read(count_seq_read),
        .count_seq_write(count_seq_write)
    );
  end else begin : g_seq_idle
    assign lease_mem.req_valid = 1'b0;
    assign lease_mem.data_valid = 1'b0;
    assign seq_events.valid = 1'b0;
  end

  tb_cache_env #(
      .SequencingUnit(SequencingUnit)
  ) env (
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
      .looked_up_count(looked_up_count),
      .seq_lease(seq_lease),
      .lease_mem(lease_mem),
      .seq_events(seq_events)
  );

endmodule
