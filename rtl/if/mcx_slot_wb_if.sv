// Per-slot fields read for a write-back

interface mcx_slot_wb_if;

  logic                                               seq_req_valid;
  logic                                               seq_req_ready;
  logic                                               stats_req_valid;
  logic                                               stats_req_ready;
  mcx_pkg::slot_t                                     req_slot;
  logic                                               seq_resp_valid;
  mcx_pkg::seq_t                                      seq;
  mcx_pkg::replay_window_t                            window;
  logic                                               lease_expired;
  logic                                               stats_resp_valid;
  mcx_pkg::life_count_t                               life;
  logic                    [mcx_pkg::COUNTERS*64-1:0] stats;

  modport cache(
      output seq_req_valid,
      output stats_req_valid,
      output req_slot,
      input seq_req_ready,
      input stats_req_ready,
      input seq_resp_valid,
      input seq,
      input window,
      input lease_expired,
      input stats_resp_valid,
      input life,
      input stats
  );

  modport seq_unit(
      input seq_req_valid,
      input req_slot,
      output seq_req_ready,
      output seq_resp_valid,
      output seq,
      output window,
      output lease_expired
  );

  modport stats_unit(
      input stats_req_valid,
      input req_slot,
      output stats_req_ready,
      output stats_resp_valid,
      output life,
      output stats
  );

  modport unit_models(
      input seq_req_valid,
      input stats_req_valid,
      input req_slot,
      output seq_req_ready,
      output stats_req_ready,
      output seq_resp_valid,
      output seq,
      output window,
      output lease_expired,
      output stats_resp_valid,
      output life,
      output stats
  );

  modport monitor(
      input seq_req_valid,
      input seq_req_ready,
      input stats_req_valid,
      input stats_req_ready,
      input req_slot,
      input seq_resp_valid,
      input seq,
      input window,
      input lease_expired,
      input stats_resp_valid,
      input life,
      input stats
  );

endinterface
