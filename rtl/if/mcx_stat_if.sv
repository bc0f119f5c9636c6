// Counter update at commit

interface mcx_stat_if;

  logic                  valid;
  mcx_pkg::stat_update_t update;

  modport source(output valid, output update);

  modport sink(input valid, input update);

endinterface
