// Sequencing and anti-replay

module mcx_seq_replay
  import mcx_pkg::*;
  import mcx_seq_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                      [AXI_ADDR_W-1:0] ctx_base,
    input  logic                      [          31:0] seq_lease,
           mcx_seq_dispatch_if.server                  dispatch,
           mcx_seq_commit_if.server                    commit,
           mcx_slot_fill_if.seq_unit                   fill,
           mcx_slot_wb_if.seq_unit                     wb,
           mcx_mem_wr_if.client                        lease_mem,
           mcx_expire_if.source                        expire,
           mcx_event_if.source                         events,
    output logic                                       count_window,
    output logic                                       count_seq_read,
    output logic                                       count_seq_write
);

  typedef enum logic [2:0] {
    WB_IDLE,
    WB_SEQ,
    WB_WINDOW,
    WB_ANSWER
  } wb_state_e;

  logic outbound_read;
  logic check_valid;
  logic check_ready;

  logic out_fill_ready;
  logic window_fill_ready;

  wb_state_e wb_state;
  slot_t wb_slot;
  logic out_wb_ready;
  logic window_wb_ready;
  seq_t out_wb_seq;
  logic out_wb_expired;
  seq_t wb_seq_q;
  logic wb_expired_q;
  replay_window_t window_wb;

  logic report_valid;
  // The event names the SA, not the slot
  // verilator lint_off UNUSEDSIGNAL
  lease_owner_t report_owner;
  // verilator lint_on UNUSEDSIGNAL

  // Outbound reads are always taken, pre-checks wait for the window port
  assign outbound_read = dispatch.req_valid && dispatch.req_dir == DIR_OUT;
  assign check_valid = dispatch.req_valid && dispatch.req_dir == DIR_IN;
  assign dispatch.req_ready = rst_n && (dispatch.req_dir == DIR_OUT || check_ready);

  // Both arrays take a fill in the same cycle
  assign fill.seq_ready = out_fill_ready && window_fill_ready;

  mcx_seq_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_base(ctx_base),
      .seq_lease(seq_lease),
      .read_valid(outbound_read),
      .read_slot(dispatch.req_slot),
      .read_seq(dispatch.resp_seq),
      .read_lease_end(dispatch.resp_lease_end),
      .read_lease_pending(dispatch.resp_lease_pending),
      .take_valid(dispatch.take_valid),
      .take_slot(dispatch.take_slot),
      .take_next(dispatch.take_next),
      .fill_valid(fill.seq_valid && window_fill_ready),
      .fill_ready(out_fill_ready),
      .fill_slot(fill.slot),
      .fill_sa(fill.sa),
      .fill_tenant(fill.tenant),
      .fill_outbound(fill.dir == DIR_OUT),
      .fill_seq(fill.seq),
      .fill_expired(fill.lease_expired && fill.dir == DIR_OUT),
      .wb_valid(wb_state == WB_SEQ),
      .wb_ready(out_wb_ready),
      .wb_slot(wb_slot),
      .wb_seq(out_wb_seq),
      .wb_expired(out_wb_expired),
      .lease_fill_valid(dispatch.lease_fill_valid),
      .lease_fill_slot(dispatch.lease_fill_slot),
      .lease_done_valid(dispatch.lease_done_valid),
      .lease_done_slot(dispatch.lease_done_slot),
      .expire_valid(expire.valid),
      .expire_slot(expire.slot),
      .report_valid(report_valid),
      .report_ready(events.ready),
      .report_owner(report_owner),
      .count_read(count_seq_read),
      .count_write(count_seq_write),
      .mem(lease_mem)
  );

  mcx_seq_window u_window (
      .clk(clk),
      .rst_n(rst_n),
      .check_valid(check_valid),
      .check_ready(check_ready),
      .check_slot(dispatch.req_slot),
      .check_esn(dispatch.req_esn),
      .check_window(dispatch.req_window),
      .check_seq_low(dispatch.req_seq_low),
      .result_valid(dispatch.resp_valid),
      .result_seq(dispatch.resp_check_seq),
      .result_replay(dispatch.resp_replay),
      .commit(commit),
      .fill_valid(fill.seq_valid && out_fill_ready),
      .fill_ready(window_fill_ready),
      .fill_slot(fill.slot),
      .fill_window(fill.window),
      .wb_valid(wb_state == WB_WINDOW),
      .wb_ready(window_wb_ready),
      .wb_slot(wb_slot),
      .wb_window(window_wb),
      .count_access(count_window)
  );

  // Lease write errors as events
  assign events.valid = report_valid;

  always_comb begin
    events.evt = '0;
    events.evt.kind = EVT_MEM_ERROR;
    events.evt.tenant = report_owner.tenant;
    events.evt.sa = report_owner.sa;
    events.evt.access = MEM_ACCESS_LEASE;
  end

  // Write-back: read the number, then the window, then answer from the window read
  assign wb.seq_req_ready = rst_n && wb_state == WB_IDLE;
  assign wb.seq_resp_valid = wb_state == WB_ANSWER;
  assign wb.seq = wb_seq_q;
  assign wb.window = window_wb;
  assign wb.lease_expired = wb_expired_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_state <= WB_IDLE;
    end else begin
      case (wb_state)
        WB_IDLE: begin
          if (wb.seq_req_valid) begin
            wb_state <= WB_SEQ;
          end
        end
        WB_SEQ: begin
          if (out_wb_ready) begin
            wb_state <= WB_WINDOW;
          end
        end
        WB_WINDOW: begin
          if (window_wb_ready) begin
            wb_state <= WB_ANSWER;
          end
        end
        default: wb_state <= WB_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (wb_state == WB_IDLE && wb.seq_req_valid) begin
      wb_slot <= wb.req_slot;
    end
  end

  // The number read in WB_SEQ arrives in the first cycle of WB_WINDOW
  logic wb_seq_arrive;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_seq_arrive <= 1'b0;
    end else begin
      wb_seq_arrive <= wb_state == WB_SEQ && out_wb_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_seq_arrive) begin
      wb_seq_q <= out_wb_seq;
      wb_expired_q <= out_wb_expired;
    end
  end

endmodule
