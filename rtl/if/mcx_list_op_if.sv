// List moves requested by the cache

interface mcx_list_op_if;

  logic              valid;
  logic              ready;
  mcx_pkg::list_op_e op;
  mcx_pkg::mshr_t    mshr;
  mcx_pkg::tenant_t  tenant;
  mcx_pkg::dir_e     dir;

  modport source(output valid, output op, output mshr, output tenant, output dir, input ready);

  modport sink(input valid, input op, input mshr, input tenant, input dir, output ready);

  modport monitor(input valid, input op, input mshr, input tenant, input dir, input ready);

endinterface
