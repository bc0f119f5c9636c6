// Hard expiry of a slot raised outside dispatch

interface mcx_expire_if;

  logic           valid;
  mcx_pkg::slot_t slot;

  modport source(output valid, output slot);

  modport sink(input valid, input slot);

  modport monitor(input valid, input slot);

endinterface
