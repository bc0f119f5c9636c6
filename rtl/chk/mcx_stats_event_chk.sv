// Event writer checker

module mcx_stats_event_chk
  import mcx_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [          16:0] used,
    input logic [          16:0] ring_size,
    input logic [          16:0] waiting,
    input logic                  load_msi,
    input logic [AXI_ADDR_W-1:0] evt_base,
    input logic                  req_valid,
    input logic                  req_ready,
    input logic [AXI_ADDR_W-1:0] req_addr,
    input logic                  data_valid,
    input logic                  data_ready,
    // Only the type and count bytes are checked
    // verilator lint_off UNUSEDSIGNAL
    input logic [AXI_DATA_W-1:0] data,
    // verilator lint_on UNUSEDSIGNAL
    input logic [AXI_STRB_W-1:0] data_strb,
    input logic                  done_valid,
    input logic                  done_error,
    input logic                  tag_valid,
    input logic                  source_take,
    input logic                  dropped,
    input logic [          16:0] issued,
    input logic [          16:0] answered,
    input logic [          16:0] produced,
    input logic [          16:0] evt_prod,
    input logic [          31:0] unsent_lost,
    input logic [          31:0] events_lost
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam int unsigned Outstanding = 8;
  localparam int unsigned PointerWidth = $clog2(Outstanding);
  localparam int unsigned FailSlots = 16;

  typedef logic [AXI_ADDR_W-1:0] address_t;
  typedef logic [PointerWidth:0] write_number_t;

  typedef struct packed {
    logic        record;
    logic        lost;
    logic [31:0] count;
  } beat_info_t;

  // Writes in flight, paired by their order on each channel
  address_t address_queue[Outstanding];
  beat_info_t beat_queue[Outstanding];
  write_number_t req_number;
  write_number_t data_number;
  write_number_t done_number;
  address_t done_address;
  beat_info_t done_beat;
  logic done_record;

  // Slots whose last write failed, as seen on the bus
  logic [FailSlots-1:0] failed_valid;
  logic [FailSlots-1:0] failed_waiting;
  logic [FailSlots-1:0] waiting_next;
  address_t failed_address[FailSlots];
  logic [FailSlots-1:0] done_hit;
  logic [FailSlots-1:0] req_hit;
  logic [FailSlots-1:0] free_pick;
  logic table_full;
  logic [16:0] ring_mask;
  logic [16:0] failed_index;
  logic [16:0] stop_bound;

  // Slots answered at least once, and the losses that acknowledged EVENTS_LOST records report
  logic [16:0] first_answers;
  logic [31:0] reported;
  logic settled;

  // -----------------------------------------------------------------------------------------
  // Pair addresses, beats and responses

  assign done_address = address_queue[done_number[PointerWidth-1:0]];
  assign done_beat = beat_queue[done_number[PointerWidth-1:0]];
  assign done_record = done_valid && done_beat.record;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_number  <= '0;
      data_number <= '0;
      done_number <= '0;
    end else begin
      if (req_valid && req_ready) begin
        address_queue[req_number[PointerWidth-1:0]] <= req_addr;
        req_number <= req_number + 1'b1;
      end
      if (data_valid && data_ready) begin
        beat_queue[data_number[PointerWidth-1:0]] <= '{
            record: &data_strb,
            lost: data[8*EVT_OFF_TYPE+:8] == EVT_EVENTS_LOST,
            count: data[8*EVT_OFF_COUNT+:32]
        };
        data_number <= data_number + 1'b1;
      end
      if (done_valid) begin
        done_number <= done_number + 1'b1;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Track failed slots from the responses

  assign ring_mask = 17'((18'(ring_size) << 1) - 1'b1);

  always_comb begin
    for (int f = 0; f < FailSlots; f++) begin
      done_hit[f] = failed_valid[f] && failed_address[f] == done_address;
      req_hit[f]  = failed_valid[f] && failed_address[f] == req_addr;
    end
  end

  assign free_pick  = ~failed_valid & (failed_valid + 1'b1);
  assign table_full = &failed_valid;

  // Clear the waiting marks on each new event, taken or dropped
  always_comb begin
    waiting_next = source_take ? '0 : failed_waiting;
    if (done_record && done_error) begin
      waiting_next = done_hit != '0 ? waiting_next | done_hit : waiting_next & ~free_pick;
    end else if (done_record) begin
      waiting_next = waiting_next & ~done_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed_valid   <= '0;
      failed_waiting <= '0;
      first_answers  <= '0;
      reported       <= '0;
    end else begin
      failed_waiting <= waiting_next;
      if (done_record && done_hit == '0) begin
        first_answers <= first_answers + 1'b1;
      end
      if (done_record && done_error && done_hit == '0) begin
        failed_valid <= failed_valid | free_pick;
      end else if (done_record && !done_error) begin
        failed_valid <= failed_valid & ~done_hit;
        if (done_beat.lost) begin
          reported <= reported + done_beat.count;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < FailSlots; f++) begin
      if (done_record && done_error && done_hit == '0 && free_pick[f]) begin
        failed_address[f] <= done_address;
      end
    end
  end

  // Find how far EVT_PROD may move before the nearest failed slot
  always_comb begin
    stop_bound = ring_size;
    for (int f = 0; f < FailSlots; f++) begin
      failed_index = (17'((failed_address[f] - evt_base) >> 6) - produced) & (ring_size - 1'b1);
      if (failed_valid[f] && failed_index < stop_bound) begin
        stop_bound = failed_index;
      end
    end
  end

  assign settled = req_number == done_number && !req_valid && failed_valid == '0 &&
      unsent_lost == '0 && !dropped;

  // -----------------------------------------------------------------------------------------
  // Ring and responses

  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) used <= ring_size)
  else $error("more records issued than the ring holds");

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 17'(issued - answered) <= 17'(Outstanding))
  else $error("more new records in flight than the writer tracks");

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_number_t'(req_number - done_number) <= write_number_t'(Outstanding))
  else $error("more writes in flight than the writer tracks");

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) done_valid |-> tag_valid)
  else $error("write response with no write outstanding");

  a_msi_covers :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) load_msi |-> waiting != '0)
  else $error("MSI with no covered record to signal");

  // -----------------------------------------------------------------------------------------
  // EVT_PROD

  // The register counts modulo twice the ring size, the writer's own count modulo 2^17
  a_prod_wrap :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      18'(evt_prod) < 18'(ring_size) << 1 && (17'(produced - evt_prod) & ring_mask) == '0)
  else $error("EVT_PROD outside twice the ring size");

  a_prod_forward :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n |=> 17'(produced - $past(
      produced
  )) <= ring_size)
  else $error("EVT_PROD moved back");

  a_prod_answered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 17'(first_answers - produced) <= ring_size)
  else $error("EVT_PROD passed a record with no write response");

  a_prod_not_failed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n |=> 17'(produced - $past(
      produced
  )) <= $past(
      stop_bound
  ))
  else $error("EVT_PROD passed a slot whose last write failed");

  // -----------------------------------------------------------------------------------------
  // Failed slots

  a_table_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      done_record && done_error && done_hit == '0 |-> !table_full)
  else $error("more failed slots at once than the writer holds");

  // A failed rewrite is repeated only after a new event
  a_again_carried :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      req_valid && req_ready |-> (req_hit & failed_waiting) == '0)
  else $error("failed slot written again with no new event");

  // -----------------------------------------------------------------------------------------
  // Lost count

  a_lost_not_over :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 32'(events_lost - reported) < 32'h8000_0000)
  else $error("EVENTS_LOST records report more events than were lost");

  a_lost_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) settled |-> events_lost == reported)
  else $error("EVENTS_LOST register differs from the acknowledged EVENTS_LOST records");

  mcx_valid_ready_chk #(
      .WIDTH(AXI_ADDR_W)
  ) u_req_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (req_valid),
      .ready  (req_ready),
      .payload(req_addr)
  );

  mcx_valid_ready_chk #(
      .WIDTH(AXI_STRB_W)
  ) u_data_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (data_valid),
      .ready  (data_ready),
      .payload(data_strb)
  );

endmodule
