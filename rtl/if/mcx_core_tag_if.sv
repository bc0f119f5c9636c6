// Tags of a lane's suite core, in job order

interface mcx_core_tag_if;

  logic            valid;
  logic            ready;
  mcx_pkg::block_t tag;

  modport source(output valid, output tag, input ready);

  modport sink(input valid, input tag, output ready);

  modport monitor(input valid, input tag, input ready);

endinterface
