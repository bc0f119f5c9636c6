// Cell read port through the crossbar

interface mcx_cell_rd_if;

  logic                                 req_valid;
  logic                                 req_ready;
  mcx_pkg::page_t                       req_page;
  logic                                 req_cell;
  logic                                 resp_valid;
  logic           [mcx_pkg::CELL_W-1:0] resp_data;

  modport reader(
      output req_valid,
      output req_page,
      output req_cell,
      input req_ready,
      input resp_valid,
      input resp_data
  );

  modport server(
      input req_valid,
      input req_page,
      input req_cell,
      output req_ready,
      output resp_valid,
      output resp_data
  );

  modport monitor(
      input req_valid,
      input req_page,
      input req_cell,
      input req_ready,
      input resp_valid,
      input resp_data
  );

endinterface
