// Sequence assignment and replay pre-check at dispatch

interface mcx_seq_dispatch_if;

  // Request: an outbound read, or an inbound pre-check
  logic                                        req_valid;
  logic                                        req_ready;
  mcx_pkg::dir_e                               req_dir;
  mcx_pkg::slot_t                              req_slot;
  logic                                        req_esn;
  logic           [mcx_pkg::WINDOW_SIZE_W-1:0] req_window;
  logic           [                      31:0] req_seq_low;

  // Outbound answer in the cycle after the request. Pending means a lease write of the slot
  // has no response yet, counting one decided in this cycle.
  mcx_pkg::seq_t                               resp_seq;
  mcx_pkg::seq_t                               resp_lease_end;
  logic                                        resp_lease_pending;

  // Inbound answer three cycles after the accepting edge
  logic                                        resp_valid;
  mcx_pkg::seq_t                               resp_check_seq;
  logic                                        resp_replay;

  // Outbound number taken: the slot's next number to issue
  logic                                        take_valid;
  mcx_pkg::slot_t                              take_slot;
  mcx_pkg::seq_t                               take_next;

  // Lease write of a fill queued, and the response to the last open lease write of a slot, from
  // the cycle in which the slot reads as no longer pending
  logic                                        lease_fill_valid;
  mcx_pkg::slot_t                              lease_fill_slot;
  logic                                        lease_done_valid;
  mcx_pkg::slot_t                              lease_done_slot;

  modport client(
      output req_valid,
      output req_dir,
      output req_slot,
      output req_esn,
      output req_window,
      output req_seq_low,
      output take_valid,
      output take_slot,
      output take_next,
      input req_ready,
      input resp_seq,
      input resp_lease_end,
      input resp_lease_pending,
      input resp_valid,
      input resp_check_seq,
      input resp_replay,
      input lease_fill_valid,
      input lease_fill_slot,
      input lease_done_valid,
      input lease_done_slot
  );

  modport server(
      input req_valid,
      input req_dir,
      input req_slot,
      input req_esn,
      input req_window,
      input req_seq_low,
      input take_valid,
      input take_slot,
      input take_next,
      output req_ready,
      output resp_seq,
      output resp_lease_end,
      output resp_lease_pending,
      output resp_valid,
      output resp_check_seq,
      output resp_replay,
      output lease_fill_valid,
      output lease_fill_slot,
      output lease_done_valid,
      output lease_done_slot
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input req_dir,
      input req_slot,
      input req_esn,
      input req_window,
      input req_seq_low,
      input take_valid,
      input take_slot,
      input take_next,
      input resp_seq,
      input resp_lease_end,
      input resp_lease_pending,
      input resp_valid,
      input resp_check_seq,
      input resp_replay,
      input lease_fill_valid,
      input lease_fill_slot,
      input lease_done_valid,
      input lease_done_slot
  );

endinterface
