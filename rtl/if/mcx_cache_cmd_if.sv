// Command access to the context cache

interface mcx_cache_cmd_if;

  logic                 req_valid;
  logic                 req_ready;
  mcx_pkg::cache_op_e   req_op;
  mcx_pkg::tenant_t     req_tenant;
  mcx_pkg::sa_t         req_sa;
  mcx_pkg::crypto_ctx_t req_ctx;
  logic                 req_refuse_blocked;
  logic                 resp_valid;
  mcx_pkg::cmd_status_e resp_status;
  mcx_pkg::slot_t       resp_slot;
  logic                 resp_blocked;
  mcx_pkg::crypto_ctx_t resp_ctx;

  modport client(
      output req_valid,
      output req_op,
      output req_tenant,
      output req_sa,
      output req_ctx,
      output req_refuse_blocked,
      input req_ready,
      input resp_valid,
      input resp_status,
      input resp_slot,
      input resp_blocked,
      input resp_ctx
  );

  modport server(
      input req_valid,
      input req_op,
      input req_tenant,
      input req_sa,
      input req_ctx,
      input req_refuse_blocked,
      output req_ready,
      output resp_valid,
      output resp_status,
      output resp_slot,
      output resp_blocked,
      output resp_ctx
  );

  modport monitor(
      input req_valid,
      input req_op,
      input req_tenant,
      input req_sa,
      input req_ctx,
      input req_refuse_blocked,
      input req_ready,
      input resp_valid,
      input resp_status,
      input resp_slot,
      input resp_blocked,
      input resp_ctx
  );

endinterface
