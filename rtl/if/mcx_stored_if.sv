// Stored packet channel from the ingress writer

interface mcx_stored_if;

  logic                   valid;
  logic                   ready;
  mcx_pkg::stored_pkt_t   pkt;
  mcx_pkg::parse_result_t result;

  modport source(output valid, output pkt, output result, input ready);

  modport sink(input valid, input pkt, input result, output ready);

  modport monitor(input valid, input pkt, input result, input ready);

endinterface
