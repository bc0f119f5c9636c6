// Crypto context read at dispatch

interface mcx_ctx_rd_if;

  logic                 req_valid;
  mcx_pkg::slot_t       req_slot;
  logic                 req_version;
  logic                 resp_valid;
  mcx_pkg::crypto_ctx_t resp_ctx;

  modport client(
      output req_valid,
      output req_slot,
      output req_version,
      input resp_valid,
      input resp_ctx
  );

  modport server(
      input req_valid,
      input req_slot,
      input req_version,
      output resp_valid,
      output resp_ctx
  );

  modport monitor(
      input req_valid,
      input req_slot,
      input req_version,
      input resp_valid,
      input resp_ctx
  );

endinterface
