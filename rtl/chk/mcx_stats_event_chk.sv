// Event writer checker

module mcx_stats_event_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [16:0] used,
    input logic [16:0] ring_size,
    input logic [16:0] waiting,
    input logic        load_msi,
    input logic        req_valid,
    input logic        req_ready,
    input logic [63:0] req_addr,
    input logic        data_valid,
    input logic        data_ready,
    input logic        done_valid,
    input logic        done_error,
    input logic        kind_valid,
    input logic        done_record,
    input logic        done_lost,
    input logic        rewinding,
    input logic        load_record,
    input logic        load_lost,
    input logic        lost_wait,
    input logic        carried,
    input logic        source_any,
    input logic [16:0] issued,
    input logic [16:0] evt_prod,
    input logic [31:0] unsent_lost,
    input logic [31:0] sent_lost,
    input logic [31:0] events_lost
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam int unsigned Outstanding = 8;

  // A lost count rises by four at most in a cycle, for three losses and one failed record
  localparam int unsigned LostStep = 4;

  logic record_ok;
  logic lost_ack;
  logic [31:0] lost_total;

  assign record_ok  = done_valid && kind_valid && done_record && !done_error && !rewinding;
  assign lost_ack   = record_ok && done_lost;
  assign lost_total = unsent_lost + sent_lost;

  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) used <= ring_size)
  else $error("more records issued than the ring holds");

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) 17'(issued - evt_prod) <= 17'(Outstanding))
  else $error("EVT_PROD passed the records issued");

  a_msi_covers :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) load_msi |-> waiting != '0)
  else $error("MSI with no answered record to signal");

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) done_valid |-> kind_valid)
  else $error("write response with no write outstanding");

  // EVT_PROD steps over a record only on its OKAY response, with no hole before it
  a_prod_on_ok :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && record_ok |=> evt_prod == $past(
      evt_prod
  ) + 1'b1)
  else $error("acknowledged record without an EVT_PROD step");

  a_prod_steady :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && !record_ok |=> evt_prod == $past(
      evt_prod
  ))
  else $error("EVT_PROD moved without an acknowledged record");

  a_prod_not_on_error :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rst_n && done_valid && done_error |=> evt_prod == $past(
      evt_prod
  ))
  else $error("EVT_PROD advanced on an error response");

  a_hole_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rewinding |-> !load_record)
  else $error("record issued behind a hole before the hole was refilled");

  // The lost count only falls by the count of an acknowledged EVENTS_LOST record
  a_lost_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rst_n && !lost_ack |=> 32'(lost_total - $past(
      lost_total
  )) <= 32'(LostStep))
  else $error("lost count fell without an acknowledged EVENTS_LOST record");

  a_lost_acked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n && lost_ack |=> 32'(lost_total - $past(
      lost_total
  ) + $past(
      sent_lost
  )) <= 32'(LostStep))
  else $error("lost count fell by more than the acknowledged EVENTS_LOST record");

  a_register_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rst_n |=> 32'(events_lost - $past(
      events_lost
  )) <= 32'(LostStep))
  else $error("EVENTS_LOST register fell");

  // A failed record's count is written again only ahead of a new event
  a_retry_carried :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      load_lost && lost_wait |-> source_any && !carried)
  else $error("EVENTS_LOST record retried with no new event to carry it");

  a_wait_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lost_wait |-> unsent_lost != '0)
  else $error("waiting for a carrier with no count to send");

  mcx_valid_ready_chk #(
      .WIDTH(64)
  ) u_req_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (req_valid),
      .ready  (req_ready),
      .payload(req_addr)
  );

  mcx_valid_ready_chk #(
      .WIDTH(1)
  ) u_data_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (data_valid),
      .ready  (data_ready),
      .payload(1'b0)
  );

endmodule
