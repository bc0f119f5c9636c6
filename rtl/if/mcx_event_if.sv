// Event to the event writer

interface mcx_event_if;

  logic            valid;
  logic            ready;
  mcx_pkg::event_t evt;

  modport source(output valid, output evt, input ready);

  modport sink(input valid, input evt, output ready);

  modport monitor(input valid, input evt, input ready);

endinterface
