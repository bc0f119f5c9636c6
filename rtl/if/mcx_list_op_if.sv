// List moves requested by the cache

interface mcx_list_op_if;

  logic                  valid;
  logic                  ready;
  mcx_pkg::list_op_e     op;
  mcx_pkg::mshr_t        mshr;
  mcx_pkg::tenant_t      tenant;
  mcx_pkg::dir_e         dir;
  logic                  drop;
  mcx_pkg::drop_reason_e drop_reason;

  modport source(
      output valid,
      output op,
      output mshr,
      output tenant,
      output dir,
      output drop,
      output drop_reason,
      input ready
  );

  modport sink(
      input valid,
      input op,
      input mshr,
      input tenant,
      input dir,
      input drop,
      input drop_reason,
      output ready
  );

  modport monitor(
      input valid,
      input op,
      input mshr,
      input tenant,
      input dir,
      input drop,
      input drop_reason,
      input ready
  );

endinterface
