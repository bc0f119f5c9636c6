// Event ring writer
module mcx_event_wr
  import mcx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  msi_enable,
    input logic [AXI_ADDR_W-1:0] evt_base,
    input logic [           4:0] evt_size_log2,
    input logic [          16:0] evt_cons,
    // Bits 1:0 are zero by the register definition
    // verilator lint_off UNUSEDSIGNAL
    input logic [AXI_ADDR_W-1:0] msi_addr,
    // verilator lint_on UNUSEDSIGNAL
    input logic [          31:0] msi_data,
    input logic [          15:0] coal_count,
    input logic [          23:0] coal_timer,

          mcx_event_if.sink classify_events,
          mcx_event_if.sink stats_events,
          mcx_event_if.sink seq_events,
    input logic             classify_lost,
    input logic             stats_lost,

    mcx_mem_wr_if.client mem,

    output logic [16:0] evt_prod,
    output logic [31:0] events_lost
);

  localparam int unsigned Sources = 3;
  localparam int unsigned Outstanding = 8;
  localparam int unsigned DataFifoDepth = 4;
  localparam int unsigned IndexWidth = 17;

  typedef logic [IndexWidth-1:0] index_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } beat_t;

  // Source arbitration
  logic [Sources-1:0] source_valid;
  logic [$clog2(Sources)-1:0] source_pick;
  event_t source_event;
  logic source_take;
  logic [Sources-1:0] source_ready;

  // Ring state
  index_t issued;
  index_t ring_size;
  index_t ring_mask;
  index_t used;
  index_t record_index;
  logic room;
  logic [31:0] pending_lost;
  logic event_dropped;
  logic [1:0] lost_now;

  // Write issue
  logic load;
  logic load_lost;
  logic load_event;
  logic load_msi;
  logic [AXI_ADDR_W-1:0] load_addr;
  beat_t load_beat;
  logic beat_room;
  logic kind_room;
  logic kind_valid;
  logic kind_is_record;
  logic record_done;

  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(DataFifoDepth+1)-1:0] beat_count;
  logic [$clog2(Outstanding+1)-1:0] kind_count;
  // verilator lint_on UNUSEDSIGNAL

  // Coalescing
  logic [16:0] waiting;
  logic [23:0] age;
  logic msi_due;

  // -----------------------------------------------------------------------------------------
  // Pick one source

  assign source_valid = {seq_events.valid, stats_events.valid, classify_events.valid};

  mcx_arb_rr #(
      .N(Sources)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (source_valid),
      .advance    (source_take),
      .grant      (source_ready),
      .grant_index(source_pick)
  );

  always_comb begin
    case (source_pick)
      2'd1: source_event = stats_events.evt;
      2'd2: source_event = seq_events.evt;
      default: source_event = classify_events.evt;
    endcase
  end

  assign classify_events.ready = source_take && source_ready[0];
  assign stats_events.ready = source_take && source_ready[1];
  assign seq_events.ready = source_take && source_ready[2];

  // -----------------------------------------------------------------------------------------
  // Ring room counts records issued, not only those answered

  assign ring_size = IndexWidth'(1) << evt_size_log2;
  assign ring_mask = (ring_size << 1) - 1'b1;
  assign used = (issued - evt_cons) & ring_mask;
  assign room = used < ring_size;
  assign record_index = issued & (ring_size - 1'b1);

  // The MSI goes first so that a stream of events cannot hold it back
  assign load = (!mem.req_valid || mem.req_ready) && beat_room && kind_room;
  assign load_msi = load && msi_due;
  assign load_lost = load && !msi_due && room && pending_lost != '0;
  assign load_event = load && !msi_due && room && pending_lost == '0 && |source_valid;
  assign event_dropped = load && !msi_due && !room && |source_valid;
  assign source_take = load_event || event_dropped;

  always_comb begin
    load_beat = '{data: '0, strb: '1};
    load_addr = evt_base + (AXI_ADDR_W'(record_index) << 6);
    if (load_msi) begin
      load_addr = {msi_addr[AXI_ADDR_W-1:6], 6'd0};
      load_beat.data = AXI_DATA_W'(msi_data) << {msi_addr[5:2], 5'd0};
      load_beat.strb = AXI_STRB_W'(4'hf) << {msi_addr[5:2], 2'd0};
    end else if (load_lost) begin
      load_beat.data = pack_record(EVT_EVENTS_LOST, '0, '0, pending_lost);
    end else begin
      load_beat.data = pack_event(source_event);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem.req_valid <= 1'b0;
    end else if (load) begin
      mem.req_valid <= load_msi || load_lost || load_event;
    end else if (mem.req_ready) begin
      mem.req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      mem.req_addr <= load_addr;
    end
  end

  assign mem.req_beats = AXI_LEN_W'(1);

  mcx_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(DataFifoDepth)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load_msi || load_lost || load_event),
      .in_ready (beat_room),
      .in_data  (load_beat),
      .out_valid(mem.data_valid),
      .out_ready(mem.data_ready),
      .out_data ({mem.data, mem.data_strb}),
      .count    (beat_count)
  );

  assign mem.data_last = 1'b1;

  // Responses come back in request order on the writer's own ID
  mcx_fifo #(
      .WIDTH(1),
      .DEPTH(Outstanding)
  ) u_kinds (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load_msi || load_lost || load_event),
      .in_ready (kind_room),
      .in_data  (!load_msi),
      .out_valid(kind_valid),
      .out_ready(mem.done_valid),
      .out_data (kind_is_record),
      .count    (kind_count)
  );

  assign record_done = mem.done_valid && kind_valid && kind_is_record;

  // -----------------------------------------------------------------------------------------
  // Indices and lost events

  assign lost_now = 2'(event_dropped) + 2'(classify_lost) + 2'(stats_lost);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
      evt_prod <= '0;
      pending_lost <= '0;
      events_lost <= '0;
    end else begin
      if (load_lost || load_event) begin
        issued <= issued + 1'b1;
      end
      if (record_done) begin
        evt_prod <= evt_prod + 1'b1;
      end
      pending_lost <= (load_lost ? '0 : pending_lost) + 32'(lost_now);
      events_lost  <= events_lost + 32'(lost_now);
    end
  end

  // -----------------------------------------------------------------------------------------
  // Coalescing: records answered and not yet signalled, and the age of the oldest

  assign msi_due = msi_enable && waiting != '0 &&
      (coal_count == '0 || coal_timer == '0 || waiting >= 17'(coal_count) || age >= coal_timer);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
      age <= '0;
    end else begin
      if (load_msi) begin
        waiting <= 17'(record_done);
        age <= '0;
      end else if (record_done && msi_enable) begin
        waiting <= waiting + 1'b1;
        if (waiting == '0) begin
          age <= '0;
        end else if (age != '1) begin
          age <= age + 1'b1;
        end
      end else if (waiting != '0 && age != '1) begin
        age <= age + 1'b1;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Record layout, little-endian integers and addresses in wire order

  function automatic logic [AXI_DATA_W-1:0] pack_record(
      input event_type_e kind, input tenant_t tenant, input sa_t sa, input logic [31:0] count);
    logic [AXI_DATA_W-1:0] record;
    record = '0;
    record[8*EVT_OFF_TYPE+:8] = kind;
    record[8*EVT_OFF_TENANT+:8] = 8'(tenant);
    record[8*EVT_OFF_SA+:16] = 16'(sa);
    record[8*EVT_OFF_COUNT+:32] = count;
    return record;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] pack_event(input event_t evt);
    logic [AXI_DATA_W-1:0] record;
    record = pack_record(evt.kind, evt.tenant, evt.sa, evt.count);
    record[8*EVT_OFF_PROTO+:8] = evt.l4_proto;
    record[8*EVT_OFF_REASON+:8] = evt.kind == EVT_MEM_ERROR ? 8'(evt.access) : 8'(evt.reason);
    record[8*EVT_OFF_SRC_PORT+:16] = evt.src_port;
    record[8*EVT_OFF_DST_PORT+:16] = evt.dst_port;
    for (int b = 0; b < 16; b++) begin
      record[8*(EVT_OFF_SRC_ADDR+b)+:8] = evt.src_addr[8*(15-b)+:8];
      record[8*(EVT_OFF_DST_ADDR+b)+:8] = evt.dst_addr[8*(15-b)+:8];
    end
    return record;
  endfunction

endmodule
