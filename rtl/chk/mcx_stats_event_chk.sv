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
    input logic        kind_valid,
    input logic        kind_is_record,
    input logic [16:0] evt_prod
);

  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used <= ring_size)
  else $error("more records issued than the ring holds");

  a_msi_covers :
  assert property (@(posedge clk) disable iff (!rst_n) load_msi |-> waiting != '0)
  else $error("MSI with no answered record to signal");

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> kind_valid)
  else $error("write response with no write outstanding");

  // A record's response advances EVT_PROD, an error response included, and an MSI's does not
  a_prod_on_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && done_valid && kind_valid && kind_is_record |=> evt_prod == $past(
      evt_prod
  ) + 1'b1)
  else $error("record response without an EVT_PROD step");

  a_prod_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !(done_valid && kind_valid && kind_is_record) |=> evt_prod == $past(
      evt_prod
  ))
  else $error("EVT_PROD moved without a record response");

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
