// Queue, MSHR list and pending list entry from the cache

interface mcx_enq_if;

  logic                valid;
  logic                ready;
  mcx_pkg::list_kind_e list;
  mcx_pkg::mshr_t      mshr;
  mcx_pkg::pkt_desc_t  desc;

  modport source(output valid, output list, output mshr, output desc, input ready);

  modport sink(input valid, input list, input mshr, input desc, output ready);

  modport monitor(input valid, input list, input mshr, input desc, input ready);

endinterface
