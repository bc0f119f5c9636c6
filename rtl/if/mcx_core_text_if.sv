// Text blocks into or out of a lane's suite core

interface mcx_core_text_if;

  logic            valid;
  logic            ready;
  mcx_pkg::block_t block;
  logic [     4:0] bytes;
  logic            last;

  modport source(output valid, output block, output bytes, output last, input ready);

  modport sink(input valid, input block, input bytes, input last, output ready);

  modport monitor(input valid, input block, input bytes, input last, input ready);

endinterface
