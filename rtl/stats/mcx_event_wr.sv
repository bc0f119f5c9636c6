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
  localparam int unsigned LostWidth = 32;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [LostWidth-1:0] lost_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } beat_t;

  typedef enum logic [1:0] {
    WRITE_MSI,
    WRITE_EVENT,
    WRITE_LOST
  } write_kind_e;

  // Source arbitration
  logic [Sources-1:0] source_valid;
  logic source_any;
  logic [$clog2(Sources)-1:0] source_pick;
  event_t source_event;
  logic source_take;
  logic [Sources-1:0] source_ready;

  // Ring state
  index_t issued;
  index_t issued_next;
  index_t issued_kept;
  index_t ring_size;
  index_t ring_mask;
  index_t used;
  index_t record_index;
  logic room;
  logic rewinding;
  logic event_dropped;
  logic dropped;
  logic [2:0] lost_arriving;

  // Lost count, split into the part not yet sent and the part in flight
  lost_t unsent_lost;
  lost_t sent_lost;
  lost_t lost_kept;
  lost_t lost_restart;
  logic lost_in_flight;
  logic lost_wait;
  logic carried;
  logic lost_ready;

  // Write issue
  logic load;
  logic load_slot;
  logic load_lost;
  logic load_event;
  logic load_record;
  logic load_msi;
  write_kind_e load_kind;
  logic [AXI_ADDR_W-1:0] load_addr;
  beat_t load_beat;
  logic beat_room;
  logic kind_room;

  // Write responses
  logic kind_valid;
  logic [1:0] kind_bits;
  write_kind_e done_kind;
  logic record_resp;
  logic record_fail;
  logic record_ok;
  logic event_fail;
  logic lost_fail;
  logic lost_ok;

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
  assign source_any   = |source_valid;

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

  // After a failed record, the lost count waits for a new event to carry it, so that a slot that
  // always fails is not written again and again
  assign lost_in_flight = sent_lost != '0;
  assign lost_ready = unsent_lost != '0 && !lost_in_flight &&
      (!lost_wait || (source_any && !carried));

  // The MSI goes first so that a stream of events cannot hold it back
  assign load = (!mem.req_valid || mem.req_ready) && beat_room && kind_room;
  assign load_msi = load && msi_due;
  assign load_slot = load && !msi_due && !rewinding;
  assign load_lost = load_slot && room && lost_ready && !dropped;
  assign load_event = load_slot && room && unsent_lost == '0 && source_any && !dropped;
  assign load_record = load_lost || load_event;

  // Drop the event on a full ring, and drop a carrier whose lost record failed before it was
  // written, because it cannot go ahead of that record
  assign event_dropped = load_slot && source_any && (!room || (lost_wait && carried));
  assign source_take = load_event || event_dropped;

  always_comb begin
    load_kind = WRITE_EVENT;
    if (load_msi) begin
      load_kind = WRITE_MSI;
    end else if (load_lost) begin
      load_kind = WRITE_LOST;
    end
  end

  always_comb begin
    load_beat = '{data: '0, strb: '1};
    load_addr = evt_base + (AXI_ADDR_W'(record_index) << 6);
    if (load_msi) begin
      load_addr = {msi_addr[AXI_ADDR_W-1:6], 6'd0};
      load_beat.data = AXI_DATA_W'(msi_data) << {msi_addr[5:2], 5'd0};
      load_beat.strb = AXI_STRB_W'(4'hf) << {msi_addr[5:2], 2'd0};
    end else if (load_lost) begin
      load_beat.data = pack_record(EVT_EVENTS_LOST, '0, '0, unsent_lost);
    end else begin
      load_beat.data = pack_event(source_event);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem.req_valid <= 1'b0;
    end else if (load) begin
      mem.req_valid <= load_msi || load_record;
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
      .in_valid (load_msi || load_record),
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
      .WIDTH($bits(write_kind_e)),
      .DEPTH(Outstanding)
  ) u_kinds (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load_msi || load_record),
      .in_ready (kind_room),
      .in_data  (load_kind),
      .out_valid(kind_valid),
      .out_ready(mem.done_valid),
      .out_data (kind_bits),
      .count    (kind_count)
  );

  assign done_kind = write_kind_e'(kind_bits);

  // -----------------------------------------------------------------------------------------
  // Record responses

  // A failed record leaves a hole at its slot, so every record issued behind it is discarded too
  assign record_resp = mem.done_valid && kind_valid && done_kind != WRITE_MSI;
  assign record_fail = record_resp && (mem.done_error || rewinding);
  assign record_ok = record_resp && !record_fail;
  assign event_fail = record_fail && done_kind == WRITE_EVENT;
  assign lost_fail = record_fail && done_kind == WRITE_LOST;
  assign lost_ok = record_ok && done_kind == WRITE_LOST;

  assign issued_kept = issued - index_t'(record_fail);
  assign issued_next = issued_kept + index_t'(load_record);

  // Issue no record until the discarded ones are answered, then refill the hole
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
      evt_prod <= '0;
      rewinding <= 1'b0;
    end else begin
      issued <= issued_next;
      if (record_ok) begin
        evt_prod <= evt_prod + 1'b1;
      end
      // A record issued now lies behind the hole, so it keeps the rewind going without a compare
      rewinding <= (rewinding || record_fail) && (load_record || issued_kept != evt_prod);
    end
  end

  // -----------------------------------------------------------------------------------------
  // Lost events

  // Count a dropped event one cycle late, to keep the room test out of the counters' carry
  // chains. No record is issued in that cycle, so the next EVENTS_LOST record still holds it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped <= 1'b0;
    end else begin
      dropped <= event_dropped;
    end
  end

  assign lost_arriving = 3'(dropped) + 3'(classify_lost) + 3'(stats_lost) + 3'(event_fail);

  // A failed EVENTS_LOST record gives its count back, so no count is dropped
  assign lost_kept = unsent_lost + lost_t'(lost_arriving) + (lost_fail ? sent_lost : '0);
  assign lost_restart = lost_t'(lost_arriving);

  // Keep the lost count, or restart it behind an EVENTS_LOST record issued now
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unsent_lost <= '0;
      sent_lost   <= '0;
      events_lost <= '0;
    end else begin
      unsent_lost <= load_lost ? lost_restart : lost_kept;
      if (load_lost) begin
        sent_lost <= unsent_lost;
      end else if (lost_ok || lost_fail) begin
        sent_lost <= '0;
      end
      events_lost <= events_lost + 32'(lost_arriving);
    end
  end

  // Track whether a waiting count has been sent ahead of an event not yet taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_wait <= 1'b0;
      carried   <= 1'b0;
    end else begin
      lost_wait <= record_fail || (lost_wait && !load_lost);
      carried   <= (lost_wait && load_lost) || (carried && source_any && !source_take);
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
        waiting <= 17'(record_ok);
        age <= '0;
      end else if (record_ok && msi_enable) begin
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
