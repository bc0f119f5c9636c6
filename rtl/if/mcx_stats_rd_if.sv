// Counter snapshot for STATS_READ

interface mcx_stats_rd_if;

  logic                                        req_valid;
  logic                                        req_ready;
  logic                                        req_by_tenant;
  mcx_pkg::slot_t                              req_slot;
  mcx_pkg::tenant_t                            req_tenant;
  mcx_pkg::dir_e                               req_dir;
  logic                                        resp_valid;
  logic             [mcx_pkg::COUNTERS*64-1:0] resp_counters;

  modport client(
      output req_valid,
      output req_by_tenant,
      output req_slot,
      output req_tenant,
      output req_dir,
      input req_ready,
      input resp_valid,
      input resp_counters
  );

  modport server(
      input req_valid,
      input req_by_tenant,
      input req_slot,
      input req_tenant,
      input req_dir,
      output req_ready,
      output resp_valid,
      output resp_counters
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input req_by_tenant,
      input req_slot,
      input req_tenant,
      input req_dir,
      input resp_valid,
      input resp_counters
  );

endinterface
