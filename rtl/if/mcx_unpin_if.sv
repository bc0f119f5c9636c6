// Pin release at commit

interface mcx_unpin_if;

  logic           valid;
  mcx_pkg::slot_t slot;
  logic           version;

  modport source(output valid, output slot, output version);

  modport sink(input valid, input slot, input version);

endinterface
