// SPI table insert and delete

interface mcx_spi_cmd_if;

  logic                 req_valid;
  logic                 req_ready;
  logic                 req_delete;
  mcx_pkg::tenant_t     req_tenant;
  mcx_pkg::spi_t        req_spi;
  mcx_pkg::sa_t         req_sa;
  logic                 resp_valid;
  mcx_pkg::cmd_status_e resp_status;

  modport client(
      output req_valid,
      output req_delete,
      output req_tenant,
      output req_spi,
      output req_sa,
      input req_ready,
      input resp_valid,
      input resp_status
  );

  modport server(
      input req_valid,
      input req_delete,
      input req_tenant,
      input req_spi,
      input req_sa,
      output req_ready,
      output resp_valid,
      output resp_status
  );

  modport monitor(
      input req_valid,
      input req_delete,
      input req_tenant,
      input req_spi,
      input req_sa,
      input req_ready,
      input resp_valid,
      input resp_status
  );

endinterface
