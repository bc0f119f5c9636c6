// Page allocation between ingress writer and admission

interface mcx_alloc_if;

  logic             req;
  mcx_pkg::tenant_t tenant;
  mcx_pkg::dir_e    dir;
  logic             grant;
  logic             deny;
  mcx_pkg::page_t   page;

  modport requester(output req, output tenant, output dir, input grant, input deny, input page);

  modport allocator(input req, input tenant, input dir, output grant, output deny, output page);

  modport monitor(input req, input tenant, input dir, input grant, input deny, input page);

endinterface
