// Lifetimes and statistics
module mcx_stats
  import mcx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [15:0] evt_coal_count,
    input logic [23:0] evt_coal_timer,

    mcx_life_if.server          life,
    mcx_stat_if.sink            stat,
    mcx_slot_fill_if.stats_unit fill,
    mcx_slot_wb_if.stats_unit   wb,
    mcx_expire_if.sink          expire,
    mcx_stats_rd_if.server      rd,
    mcx_event_if.source         events,

    // Limits of the SA being filled, beside the fill handshake

    // Ingress frames per port: accepted, or dropped with a reason
    input logic            host_accept,
    input logic            host_drop_valid,
    input ingress_reason_e host_drop_reason,
    input logic            net_accept,
    input logic            net_drop_valid,
    input ingress_reason_e net_drop_reason,

    output logic [DIRS-1:0][INGRESS_REASONS-1:0][63:0] ingress_counts,
    output logic                                       event_lost,
    output logic                                       life_access,
    output logic                                       sa_stats_access,
    output logic                                       ready
);

  localparam int unsigned LifeWidth = $bits(life_count_t);
  localparam int unsigned CounterWidth = COUNTERS * 64;
  localparam int unsigned TenantAddrWidth = TENANT_W + 1;
  localparam int unsigned EventFifoDepth = 4;

  typedef struct packed {
    event_type_e kind;
    tenant_t     tenant;
    sa_t         sa;
  } life_event_t;

  typedef struct packed {
    logic    soft_hit;
    logic    hard_hit;
    tenant_t tenant;
    sa_t     sa;
  } in_event_t;

  // Update routing
  logic sa_update;
  logic tenant_update;
  logic in_charge;
  logic per_sa_reason;

  // Outbound lifetime array
  logic life_ren;
  slot_t life_raddr;
  logic life_wen;
  slot_t life_waddr;
  life_count_t life_wdata;
  life_count_t life_rdata;
  life_count_t life_count;
  logic forward_hit;
  life_count_t forward_count;
  slot_t read_slot;
  logic written_valid;
  logic written_by_dispatch;
  slot_t written_slot;
  life_count_t written_count;
  logic clear_valid;
  logic clear_swapped;
  slot_t clear_slot;
  life_count_t clear_count;
  logic clear_swap;
  logic clear_live;
  logic clear_write;
  logic clear_superseded;
  logic expiry_clear;
  logic [SLOTS-1:0] in_expired;
  logic expired_q;
  logic wb_expired_q;

  // Per-SA, per-tenant and inbound lifetime arrays
  logic sa_read_ready;
  logic sa_resp_valid;
  logic [CounterWidth-1:0] sa_resp_data;
  logic sa_load_ready;
  logic sa_read_for_rd;
  logic tenant_read_ready;
  logic tenant_resp_valid;
  logic [CounterWidth-1:0] tenant_resp_data;
  logic in_read_ready;
  logic in_resp_charged;
  life_count_t in_resp_count;
  logic in_load_ready;
  logic in_soft;
  logic in_hard;
  logic in_stale;
  logic in_expire;
  slot_t in_slot;
  tenant_t in_tenant;
  sa_t in_sa;

  // Outputs of shared blocks that this unit does not need
  // verilator lint_off UNUSEDSIGNAL
  logic sa_cleared;
  logic tenant_load_ready;
  logic in_resp_valid;
  logic [$clog2(EventFifoDepth+1)-1:0] out_count;
  logic [$clog2(EventFifoDepth+1)-1:0] in_count;
  // verilator lint_on UNUSEDSIGNAL

  // Fill and write-back
  logic fill_go;
  logic wb_go;
  logic rd_sa_go;

  // Events
  logic out_push;
  life_event_t out_entry;
  logic out_valid;
  logic out_pop;
  life_event_t out_head;
  logic out_room;
  logic in_push;
  in_event_t in_entry;
  logic in_valid;
  logic in_pop;
  in_event_t in_head;
  logic in_room;
  logic in_soft_sent;
  logic summary_valid;
  logic summary_ready;
  tenant_t summary_tenant;
  logic [31:0] summary_count;
  drop_reason_e summary_reason;
  logic event_load;

  // -----------------------------------------------------------------------------------------
  // Route each commit update

  always_comb begin
    case (stat.update.drop_reason)
      DROP_DST_MISMATCH, DROP_HARD_LIFE, DROP_SEQ_OVERFLOW, DROP_REPLAY, DROP_ICV, DROP_PADDING,
      DROP_FLUSHED:
      per_sa_reason = 1'b1;
      default: per_sa_reason = 1'b0;
    endcase
  end

  assign tenant_update = stat.valid && (stat.update.sent || stat.update.drop_reason != DROP_NONE);
  assign sa_update = tenant_update && stat.update.sa_known && (stat.update.sent || per_sa_reason);
  assign in_charge = stat.valid && stat.update.sa_known && stat.update.sent &&
      stat.update.dir == DIR_IN;

  mcx_stats_counters #(
      .DEPTH(SLOTS)
  ) u_sa (
      .clk            (clk),
      .rst_n          (rst_n),
      .update_valid   (sa_update),
      .update_addr    (stat.update.slot),
      .update_sent    (stat.update.sent),
      .update_reason  (stat.update.drop_reason),
      .update_length  (stat.update.out_length),
      .side_read_valid(wb_go || rd_sa_go),
      .side_read_ready(sa_read_ready),
      .side_read_addr (wb.stats_req_valid ? wb.req_slot : rd.req_slot),
      .side_resp_valid(sa_resp_valid),
      .side_resp_data (sa_resp_data),
      .load_valid     (fill_go && !fill.life_only),
      .load_ready     (sa_load_ready),
      .load_addr      (fill.slot),
      .load_data      (fill.stats),
      .cleared        (sa_cleared)
  );

  mcx_stats_counters #(
      .DEPTH(QUEUES),
      .CLEAR_ON_RESET(1'b1)
  ) u_tenant (
      .clk            (clk),
      .rst_n          (rst_n),
      .update_valid   (tenant_update),
      .update_addr    ({stat.update.tenant, stat.update.dir}),
      .update_sent    (stat.update.sent),
      .update_reason  (stat.update.drop_reason),
      .update_length  (stat.update.out_length),
      .side_read_valid(rd.req_valid && rd.req_by_tenant),
      .side_read_ready(tenant_read_ready),
      .side_read_addr (TenantAddrWidth'({rd.req_tenant, rd.req_dir})),
      .side_resp_valid(tenant_resp_valid),
      .side_resp_data (tenant_resp_data),
      .load_valid     (1'b0),
      .load_ready     (tenant_load_ready),
      .load_addr      ('0),
      .load_data      ('0),
      .cleared        (ready)
  );

  mcx_stats_life_in u_life_in (
      .clk              (clk),
      .rst_n            (rst_n),
      .charge_valid     (in_charge),
      .charge_slot      (stat.update.slot),
      .charge_tenant    (stat.update.tenant),
      .charge_length    (stat.update.length),
      .soft_crossed     (in_soft),
      .hard_crossed     (in_hard),
      .crossed_stale    (in_stale),
      .crossed_slot     (in_slot),
      .crossed_tenant   (in_tenant),
      .crossed_sa       (in_sa),
      .side_read_valid  (wb_go),
      .side_read_ready  (in_read_ready),
      .side_read_addr   (wb.req_slot),
      .side_resp_valid  (in_resp_valid),
      .side_resp_charged(in_resp_charged),
      .side_resp_count  (in_resp_count),
      .load_valid       (fill_go),
      .load_ready       (in_load_ready),
      .load_addr        (fill.slot),
      .load_sa          (fill.sa),
      .load_limits      (fill.limits),
      .load_count       (fill.life)
  );

  // -----------------------------------------------------------------------------------------
  // Outbound lifetime array, dispatch first on both ports

  // Take each clear at once and swap it in only after dispatch has written the slot in neither
  // this cycle nor the last. Dispatch forwards its own last two writes, so an earlier swap would
  // let a count read before the clear reach a decision made after it.
  assign clear_swap = clear_valid && !clear_swapped &&
      !(life.write_valid && life.write_slot == clear_slot) &&
      !(written_by_dispatch && written_slot == clear_slot);
  assign clear_live = clear_swapped || clear_swap;
  assign clear_write = clear_valid && clear_live && !life.write_valid;
  assign clear_superseded = clear_valid && clear_swapped && life.write_valid &&
      life.write_slot == clear_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_valid   <= 1'b0;
      clear_swapped <= 1'b0;
    end else if (fill_go) begin
      clear_valid   <= 1'b1;
      clear_swapped <= 1'b0;
    end else if (clear_write || clear_superseded) begin
      clear_valid   <= 1'b0;
      clear_swapped <= 1'b0;
    end else if (clear_swap) begin
      clear_swapped <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_go) begin
      clear_slot  <= fill.slot;
      clear_count <= fill.life;
    end
  end

  assign life_ren   = life.req_valid || wb_go;
  assign life_raddr = life.req_valid ? life.req_slot : wb.req_slot;
  assign life_wen   = life.write_valid || clear_write;
  assign life_waddr = life.write_valid ? life.write_slot : clear_slot;
  assign life_wdata = life.write_valid ? life.write_count : clear_count;

  mcx_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(LifeWidth)
  ) u_life_out (
      .clk  (clk),
      .ren  (life_ren),
      .raddr(life_raddr),
      .rdata(life_rdata),
      .wen  (life_wen),
      .waddr(life_waddr),
      .wdata(life_wdata)
  );

  // Forward the writes of this and the last cycle and a swapped clear that waits for the port,
  // newest first. The choice is made from flops, so the array output passes one multiplexer.
  always_ff @(posedge clk) begin
    if (life_ren) begin
      read_slot <= life_raddr;
    end
    written_slot  <= life_waddr;
    written_count <= life_wdata;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_valid <= 1'b0;
      written_by_dispatch <= 1'b0;
    end else begin
      written_valid <= life_wen;
      written_by_dispatch <= life.write_valid;
    end
  end

  always_comb begin
    forward_hit = 1'b1;
    if (life_wen && life_waddr == read_slot) begin
      forward_count = life_wdata;
    end else if (clear_valid && clear_live && clear_slot == read_slot) begin
      forward_count = clear_count;
    end else begin
      forward_count = written_count;
      forward_hit   = written_valid && written_slot == read_slot;
    end
  end

  assign life_count = forward_hit ? forward_count : life_rdata;

  // An update of an outbound SA keeps the expiry of a lease error, because no lease is written
  assign expiry_clear = fill_go && !(fill.life_only && fill.dir == DIR_OUT);

  // A crossing of counts that a load is about to replace leaves the new SA unexpired
  assign in_expire = in_hard && !in_stale;

  // Inbound expiry and lease write errors reach dispatch through a flag per slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_expired <= '0;
    end else begin
      if (expiry_clear) begin
        in_expired[fill.slot] <= 1'b0;
      end
      if (in_expire) begin
        in_expired[in_slot] <= 1'b1;
      end
      if (expire.valid) begin
        in_expired[expire.slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      life.resp_valid <= 1'b0;
    end else begin
      life.resp_valid <= life.req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (life.req_valid) begin
      expired_q <= (in_expired[life.req_slot] && !(expiry_clear && fill.slot == life.req_slot)) ||
          (in_expire && in_slot == life.req_slot) || (expire.valid && expire.slot == life.req_slot);
    end
  end

  always_comb begin
    life.resp_count = life_count;
    life.resp_count.hard_expired = life_count.hard_expired || expired_q;
  end

  assign life_access = life.write_valid || in_charge;
  assign sa_stats_access = sa_update;

  // -----------------------------------------------------------------------------------------
  // Fill, write-back and STATS_READ

  assign fill.stats_ready = !clear_valid && in_load_ready && (fill.life_only || sa_load_ready);
  assign fill_go = fill.stats_valid && fill.stats_ready;

  // A write-back of a slot waits for its clear to swap in, so the record never takes the old counts
  assign wb.stats_req_ready = !life.req_valid && sa_read_ready && in_read_ready &&
      !(clear_valid && !clear_live && clear_slot == wb.req_slot);
  assign wb_go = wb.stats_req_valid && wb.stats_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb.stats_resp_valid <= 1'b0;
    end else begin
      wb.stats_resp_valid <= wb_go;
    end
  end

  // The flag also carries a lease error into the record
  always_ff @(posedge clk) begin
    if (wb_go) begin
      wb_expired_q <= (in_expired[wb.req_slot] && !(expiry_clear && fill.slot == wb.req_slot)) ||
          (expire.valid && expire.slot == wb.req_slot);
    end
  end

  always_comb begin
    wb.life = in_resp_charged ? in_resp_count : life_count;
    wb.life.hard_expired = wb.life.hard_expired || wb_expired_q;
  end
  assign wb.stats = sa_resp_data;

  // Write-backs go before snapshots on the per-SA array
  assign rd_sa_go = rd.req_valid && rd.req_ready && !rd.req_by_tenant;
  assign rd.req_ready = rd.req_by_tenant ? tenant_read_ready :
      ready && !wb.stats_req_valid && sa_read_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sa_read_for_rd <= 1'b0;
    end else begin
      sa_read_for_rd <= rd_sa_go;
    end
  end

  assign rd.resp_valid = tenant_resp_valid || (sa_resp_valid && sa_read_for_rd);
  assign rd.resp_counters = tenant_resp_valid ? tenant_resp_data : sa_resp_data;

  // -----------------------------------------------------------------------------------------
  // Ingress counters per direction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ingress_counts <= '0;
    end else begin
      for (int r = 0; r < INGRESS_REASONS; r++) begin
        ingress_counts[DIR_OUT][r] <= ingress_counts[DIR_OUT][r] + 64'(r == 0 ? host_accept :
            host_drop_valid && host_drop_reason == ingress_reason_e'(r));
        ingress_counts[DIR_IN][r] <= ingress_counts[DIR_IN][r] + 64'(r == 0 ? net_accept :
            net_drop_valid && net_drop_reason == ingress_reason_e'(r));
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Lifetime events and drop summaries

  always_comb begin
    out_entry = '{kind: EVT_SOFT_LIFE, tenant: life.write_tenant, sa: life.write_sa};
    if (life.write_seq_overflow) begin
      out_entry.kind = EVT_SEQ_OVERFLOW;
    end else if (life.write_hard_crossed) begin
      out_entry.kind = EVT_HARD_LIFE;
    end
  end

  assign out_push = life.write_valid &&
      (life.write_soft_crossed || life.write_hard_crossed || life.write_seq_overflow);

  mcx_fifo #(
      .WIDTH($bits(life_event_t)),
      .DEPTH(EventFifoDepth)
  ) u_out_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_room),
      .in_data  (out_entry),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data (out_head),
      .count    (out_count)
  );

  assign in_push  = in_soft || in_hard;
  assign in_entry = '{soft_hit: in_soft, hard_hit: in_hard, tenant: in_tenant, sa: in_sa};

  mcx_fifo #(
      .WIDTH($bits(in_event_t)),
      .DEPTH(EventFifoDepth)
  ) u_in_events (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_push),
      .in_ready (in_room),
      .in_data  (in_entry),
      .out_valid(in_valid),
      .out_ready(in_pop),
      .out_data (in_head),
      .count    (in_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_lost <= 1'b0;
    end else begin
      event_lost <= (out_push && !out_room) || (in_push && !in_room);
    end
  end

  // Leave unknown SPIs out of the summaries, because they are dropped silently
  mcx_stats_summary u_summary (
      .clk           (clk),
      .rst_n         (rst_n),
      .coal_count    (evt_coal_count),
      .coal_timer    (evt_coal_timer),
      .drop_valid    (tenant_update && !stat.update.sent &&
                      stat.update.drop_reason != DROP_UNKNOWN_SPI),
      .drop_tenant   (stat.update.tenant),
      .drop_reason   (stat.update.drop_reason),
      .summary_valid (summary_valid),
      .summary_ready (summary_ready),
      .summary_tenant(summary_tenant),
      .summary_count (summary_count),
      .summary_reason(summary_reason)
  );

  // Lifetime events first, inbound before outbound, a soft event before a hard one
  assign event_load = !events.valid || events.ready;
  assign in_pop = event_load && in_valid && (!in_head.soft_hit || !in_head.hard_hit || in_soft_sent);
  assign out_pop = event_load && !in_valid && out_valid;
  assign summary_ready = event_load && !in_valid && !out_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_soft_sent <= 1'b0;
    end else if (event_load && in_valid) begin
      in_soft_sent <= !in_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.valid <= 1'b0;
    end else if (event_load) begin
      events.valid <= in_valid || out_valid || summary_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (event_load) begin
      events.evt <= '0;
      if (in_valid) begin
        events.evt.kind <= in_head.soft_hit && !in_soft_sent ? EVT_SOFT_LIFE : EVT_HARD_LIFE;
        events.evt.tenant <= in_head.tenant;
        events.evt.sa <= in_head.sa;
      end else if (out_valid) begin
        events.evt.kind <= out_head.kind;
        events.evt.tenant <= out_head.tenant;
        events.evt.sa <= out_head.sa;
      end else begin
        events.evt.kind   <= EVT_DROP_SUMMARY;
        events.evt.tenant <= summary_tenant;
        events.evt.count  <= summary_count;
        events.evt.reason <= summary_reason;
      end
    end
  end

endmodule
