// Lifetime check and charge

interface mcx_life_if;

  logic              req_valid;
  mcx_pkg::slot_t    req_slot;
  mcx_pkg::pkt_len_t req_length;
  logic              req_charge;
  logic              resp_valid;
  logic              resp_hard;
  logic              resp_soft_crossed;
  logic              resp_hard_crossed;

  modport client(
      output req_valid,
      output req_slot,
      output req_length,
      output req_charge,
      input resp_valid,
      input resp_hard,
      input resp_soft_crossed,
      input resp_hard_crossed
  );

  modport server(
      input req_valid,
      input req_slot,
      input req_length,
      input req_charge,
      output resp_valid,
      output resp_hard,
      output resp_soft_crossed,
      output resp_hard_crossed
  );

  modport monitor(
      input req_valid,
      input req_slot,
      input req_length,
      input req_charge,
      input resp_valid,
      input resp_hard,
      input resp_soft_crossed,
      input resp_hard_crossed
  );

endinterface
