// Replay check and window update at commit

interface mcx_seq_commit_if;

  logic                                        req_valid;
  logic                                        req_ready;
  mcx_pkg::slot_t                              req_slot;
  mcx_pkg::seq_t                               req_seq;
  logic           [mcx_pkg::WINDOW_SIZE_W-1:0] req_window;
  logic                                        req_update;
  // One answer per request, in request order, never held off
  logic                                        resp_valid;
  logic                                        resp_replay;

  modport client(
      output req_valid,
      output req_slot,
      output req_seq,
      output req_window,
      output req_update,
      input req_ready,
      input resp_valid,
      input resp_replay
  );

  modport server(
      input req_valid,
      input req_slot,
      input req_seq,
      input req_window,
      input req_update,
      output req_ready,
      output resp_valid,
      output resp_replay
  );

  modport monitor(
      input req_valid,
      input req_slot,
      input req_seq,
      input req_window,
      input req_update,
      input req_ready,
      input resp_valid,
      input resp_replay
  );

endinterface
