// Tenant configuration broadcast

interface mcx_tenant_cfg_if;

  logic                 valid;
  mcx_pkg::tenant_t     tenant;
  mcx_pkg::tenant_cfg_t cfg;

  modport source(output valid, output tenant, output cfg);

  modport sink(input valid, input tenant, input cfg);

endinterface
