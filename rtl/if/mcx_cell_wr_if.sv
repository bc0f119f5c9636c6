// Cell write port into the packet buffer

interface mcx_cell_wr_if;

  logic                                 valid;
  logic                                 ready;
  mcx_pkg::page_t                       page;
  logic                                 cell_sel;
  logic           [mcx_pkg::CELL_W-1:0] data;

  modport source(output valid, output page, output cell_sel, output data, input ready);

  modport sink(input valid, input page, input cell_sel, input data, output ready);

  modport monitor(input valid, input page, input cell_sel, input data, input ready);

endinterface
