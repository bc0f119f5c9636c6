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
  localparam int unsigned FailSlots = 16;
  localparam int unsigned FailIndexWidth = $clog2(FailSlots);
  localparam int unsigned FlightWidth = $clog2(FailSlots) + 1;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [LostWidth-1:0] lost_t;
  typedef logic [FailSlots-1:0] fail_mask_t;
  typedef logic [FailIndexWidth-1:0] fail_index_t;
  typedef logic [FlightWidth-1:0] flight_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } beat_t;

  typedef enum logic [1:0] {
    WRITE_MSI,
    WRITE_EVENT,
    WRITE_LOST,
    WRITE_AGAIN
  } write_kind_e;

  // The count rides with a new EVENTS_LOST record and the table entry with a rewrite
  typedef struct packed {
    write_kind_e kind;
    fail_index_t entry;
    lost_t       count;
  } write_tag_t;

  // Source arbitration
  logic [Sources-1:0] source_valid;
  logic source_any;
  logic [$clog2(Sources)-1:0] source_pick;
  event_t source_event;
  logic source_take;
  logic [Sources-1:0] source_ready;

  // Ring state, in counters that run modulo 2^17 and so also modulo twice any ring size
  index_t issued;
  index_t produced;
  index_t answered;
  index_t ring_size;
  index_t ring_mask;
  index_t used;
  index_t record_slot;
  index_t record_index;
  flight_t in_flight;
  logic room;
  logic fail_room;
  logic record_room;
  logic event_dropped;
  logic dropped;
  logic [1:0] lost_arriving;
  lost_t unsent_lost;
  logic lost_in_flight;

  // Failed slots, each waiting for an OKAY answer to an EVENTS_LOST record
  fail_mask_t fail_valid;
  fail_mask_t fail_armed;
  fail_mask_t fail_busy;
  index_t fail_slot[FailSlots];
  lost_t fail_count[FailSlots];
  flight_t fail_total;
  fail_mask_t fail_free;
  fail_mask_t fail_new;
  fail_mask_t again_pick;
  fail_mask_t again_sent;
  fail_mask_t again_done;
  fail_mask_t again_healed;
  fail_mask_t fail_rearm;
  fail_index_t again_entry;
  index_t again_slot;
  lost_t again_count;
  logic again_any;
  index_t stop_distance[FailSlots];
  index_t prod_reach;
  index_t prod_advance;

  // Write issue
  logic load;
  logic load_slot;
  logic load_again;
  logic load_lost;
  logic load_event;
  logic load_record;
  logic load_msi;
  write_tag_t load_tag;
  logic [AXI_ADDR_W-1:0] load_addr;
  beat_t load_beat;
  logic beat_room;
  logic tag_room;

  // Write responses
  logic tag_valid;
  write_tag_t done_tag;
  logic record_resp;
  logic first_resp;
  logic first_fail;
  logic event_fail;
  logic again_resp;

  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(DataFifoDepth+1)-1:0] beat_count;
  logic [$clog2(Outstanding+1)-1:0] tag_count;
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

  // Issue a new record only while the table can take every record in flight should it fail.
  // With no failure in the table this never binds, because fewer records are in flight.
  assign in_flight = flight_t'(issued - answered);
  assign fail_room = fail_total + in_flight < flight_t'(FailSlots);
  assign record_room = room && fail_room;

  // -----------------------------------------------------------------------------------------
  // Choose the next write

  mcx_arb_prio #(
      .N(FailSlots)
  ) u_again_pick (
      .req  (fail_armed),
      .grant(again_pick)
  );

  assign again_any = |fail_armed;

  always_comb begin
    again_entry = '0;
    again_slot  = '0;
    again_count = '0;
    for (int f = 0; f < FailSlots; f++) begin
      if (again_pick[f]) begin
        again_entry = fail_index_t'(f);
        again_slot  = fail_slot[f];
        again_count = fail_count[f];
      end
    end
  end

  // The MSI goes first so that a stream of events cannot hold it back, then a failed slot
  assign load = (!mem.req_valid || mem.req_ready) && beat_room && tag_room;
  assign load_msi = load && msi_due;
  assign load_again = load && !msi_due && again_any;
  assign load_slot = load && !msi_due && !again_any;
  assign load_lost = load_slot && record_room && unsent_lost != '0 && !lost_in_flight && !dropped;
  assign load_event = load_slot && record_room && unsent_lost == '0 && source_any && !dropped;
  assign load_record = load_lost || load_event;

  // Drop the event on a full ring or a full table of failed slots
  assign event_dropped = load_slot && source_any && !record_room;
  assign source_take = load_event || event_dropped;

  always_comb begin
    load_tag = '{kind: WRITE_EVENT, entry: again_entry, count: unsent_lost};
    if (load_msi) begin
      load_tag.kind = WRITE_MSI;
    end else if (load_again) begin
      load_tag.kind = WRITE_AGAIN;
    end else if (load_lost) begin
      load_tag.kind = WRITE_LOST;
    end
  end

  assign record_slot  = load_again ? again_slot : issued;
  assign record_index = record_slot & (ring_size - 1'b1);

  always_comb begin
    load_beat = '{data: '0, strb: '1};
    load_addr = evt_base + (AXI_ADDR_W'(record_index) << 6);
    if (load_msi) begin
      load_addr = {msi_addr[AXI_ADDR_W-1:6], 6'd0};
      load_beat.data = AXI_DATA_W'(msi_data) << {msi_addr[5:2], 5'd0};
      load_beat.strb = AXI_STRB_W'(4'hf) << {msi_addr[5:2], 2'd0};
    end else if (load_again) begin
      load_beat.data = pack_record(EVT_EVENTS_LOST, '0, '0, again_count);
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
      mem.req_valid <= load_msi || load_again || load_record;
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
      .in_valid (load_msi || load_again || load_record),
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
      .WIDTH($bits(write_tag_t)),
      .DEPTH(Outstanding)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load_msi || load_again || load_record),
      .in_ready (tag_room),
      .in_data  (load_tag),
      .out_valid(tag_valid),
      .out_ready(mem.done_valid),
      .out_data (done_tag),
      .count    (tag_count)
  );

  // -----------------------------------------------------------------------------------------
  // Record responses

  // The first answer of each new record comes in slot order, so a counter names its slot
  assign record_resp = mem.done_valid && tag_valid && done_tag.kind != WRITE_MSI;
  assign first_resp  = record_resp && done_tag.kind != WRITE_AGAIN;
  assign first_fail  = first_resp && mem.done_error;
  assign event_fail  = first_fail && done_tag.kind == WRITE_EVENT;
  assign again_resp  = record_resp && done_tag.kind == WRITE_AGAIN;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued   <= '0;
      answered <= '0;
    end else begin
      issued   <= issued + index_t'(load_record);
      answered <= answered + index_t'(first_resp);
    end
  end

  // -----------------------------------------------------------------------------------------
  // Failed slot table

  // Take a free entry for a new record that failed
  mcx_arb_prio #(
      .N(FailSlots)
  ) u_free_pick (
      .req  (~fail_valid),
      .grant(fail_free)
  );

  assign fail_new = first_fail ? fail_free : '0;
  assign again_sent = load_again ? again_pick : '0;
  assign again_done = again_resp ? fail_mask_t'(1) << done_tag.entry : '0;
  assign again_healed = mem.done_error ? '0 : again_done;

  // A slot whose rewrite failed is armed again by the next event, taken or dropped. No entry is
  // armed while an event is taken, so each event sends one rewrite per waiting slot at most.
  assign fail_rearm = source_take ? fail_valid & ~fail_busy : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_valid <= '0;
      fail_armed <= '0;
      fail_busy  <= '0;
      fail_total <= '0;
    end else begin
      fail_valid <= (fail_valid | fail_new) & ~again_healed;
      fail_armed <= (fail_armed & ~again_sent) | fail_rearm | fail_new;
      fail_busy  <= (fail_busy | again_sent) & ~again_done;
      fail_total <= fail_total + flight_t'(first_fail) - flight_t'(again_healed != '0);
    end
  end

  // Keep the slot and the count that its EVENTS_LOST record must carry
  always_ff @(posedge clk) begin
    for (int f = 0; f < FailSlots; f++) begin
      if (fail_new[f]) begin
        fail_slot[f]  <= answered;
        fail_count[f] <= done_tag.kind == WRITE_EVENT ? lost_t'(1) : done_tag.count;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // EVT_PROD moves at once to the nearest failed slot or the first slot not yet answered

  // Take the least distance in a tree, to keep the compare chain short
  function automatic index_t nearest(input index_t distance[FailSlots]);
    index_t level[FailSlots];
    level = distance;
    for (int width = FailSlots / 2; width >= 1; width /= 2) begin
      for (int i = 0; i < width; i++) begin
        level[i] = level[2*i+1] < level[2*i] ? level[2*i+1] : level[2*i];
      end
    end
    return level[0];
  endfunction

  always_comb begin
    for (int f = 0; f < FailSlots; f++) begin
      stop_distance[f] = fail_valid[f] ? fail_slot[f] - produced : answered - produced;
    end
    prod_reach = nearest(stop_distance);
  end

  // Step on the answer itself when EVT_PROD has caught up, as before any failure
  assign prod_advance = produced == answered ? index_t'(first_resp && !mem.done_error) : prod_reach;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      produced <= '0;
    end else begin
      produced <= produced + prod_advance;
    end
  end

  assign evt_prod = produced & ring_mask;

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

  assign lost_arriving = 2'(dropped) + 2'(classify_lost) + 2'(stats_lost);

  // Keep one new EVENTS_LOST record in flight at most, so that a stream of upstream losses does
  // not fill the ring with records of one loss each
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_in_flight <= 1'b0;
    end else if (load_lost) begin
      lost_in_flight <= 1'b1;
    end else if (first_resp && done_tag.kind == WRITE_LOST) begin
      lost_in_flight <= 1'b0;
    end
  end

  // Restart the unsent count behind an EVENTS_LOST record issued now. A failed event is counted
  // by its own slot, not by the next record.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unsent_lost <= '0;
      events_lost <= '0;
    end else begin
      unsent_lost <= (load_lost ? '0 : unsent_lost) + lost_t'(lost_arriving);
      events_lost <= events_lost + 32'(lost_arriving) + 32'(event_fail);
    end
  end

  // -----------------------------------------------------------------------------------------
  // Coalescing: records covered by EVT_PROD and not yet signalled, and the age of the oldest

  assign msi_due = msi_enable && waiting != '0 &&
      (coal_count == '0 || coal_timer == '0 || waiting >= 17'(coal_count) || age >= coal_timer);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= '0;
      age <= '0;
    end else begin
      if (load_msi) begin
        waiting <= prod_advance;
        age <= '0;
      end else if (prod_advance != '0 && msi_enable) begin
        waiting <= waiting + prod_advance;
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
