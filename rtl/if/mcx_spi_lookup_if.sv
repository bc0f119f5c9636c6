// SPI lookup request and response

interface mcx_spi_lookup_if;

  logic             req_valid;
  mcx_pkg::tenant_t req_tenant;
  mcx_pkg::spi_t    req_spi;
  logic             resp_valid;
  logic             resp_hit;
  mcx_pkg::sa_t     resp_sa;

  modport client(
      output req_valid,
      output req_tenant,
      output req_spi,
      input resp_valid,
      input resp_hit,
      input resp_sa
  );

  modport server(
      input req_valid,
      input req_tenant,
      input req_spi,
      output resp_valid,
      output resp_hit,
      output resp_sa
  );

  modport monitor(
      input req_valid,
      input req_tenant,
      input req_spi,
      input resp_valid,
      input resp_hit,
      input resp_sa
  );

endinterface
