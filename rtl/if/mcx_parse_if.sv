// Parser result channel

interface mcx_parse_if;

  logic                   valid;
  logic                   ready;
  mcx_pkg::parse_result_t result;
  mcx_pkg::ingress_user_t user;

  modport source(output valid, output result, output user, input ready);

  modport sink(input valid, input result, input user, output ready);

  modport monitor(input valid, input result, input user, input ready);

endinterface
