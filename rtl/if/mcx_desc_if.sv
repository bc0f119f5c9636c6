// Packet descriptor channel

interface mcx_desc_if;

  logic               valid;
  logic               ready;
  mcx_pkg::pkt_desc_t desc;

  modport source(output valid, output desc, input ready);

  modport sink(input valid, input desc, output ready);

  modport monitor(input valid, input desc, input ready);

endinterface
