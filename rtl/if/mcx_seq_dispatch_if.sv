// Sequence assignment and replay pre-check at dispatch

interface mcx_seq_dispatch_if;

  logic                                        req_valid;
  mcx_pkg::dir_e                               req_dir;
  mcx_pkg::slot_t                              req_slot;
  logic                                        req_esn;
  logic           [mcx_pkg::WINDOW_SIZE_W-1:0] req_window;
  logic           [                      31:0] req_seq_low;
  logic                                        req_commit;
  logic                                        resp_valid;
  mcx_pkg::seq_t                               resp_seq;
  logic                                        resp_overflow;
  logic                                        resp_replay;
  logic                                        resp_lease_wait;

  modport client(
      output req_valid,
      output req_dir,
      output req_slot,
      output req_esn,
      output req_window,
      output req_seq_low,
      output req_commit,
      input resp_valid,
      input resp_seq,
      input resp_overflow,
      input resp_replay,
      input resp_lease_wait
  );

  modport server(
      input req_valid,
      input req_dir,
      input req_slot,
      input req_esn,
      input req_window,
      input req_seq_low,
      input req_commit,
      output resp_valid,
      output resp_seq,
      output resp_overflow,
      output resp_replay,
      output resp_lease_wait
  );

  modport monitor(
      input req_valid,
      input req_dir,
      input req_slot,
      input req_esn,
      input req_window,
      input req_seq_low,
      input req_commit,
      input resp_valid,
      input resp_seq,
      input resp_overflow,
      input resp_replay,
      input resp_lease_wait
  );

endinterface
