// Memory read client port

interface mcx_mem_rd_if;

  logic                           req_valid;
  logic                           req_ready;
  logic [mcx_pkg::AXI_ADDR_W-1:0] req_addr;
  logic [ mcx_pkg::AXI_LEN_W-1:0] req_beats;
  logic [    mcx_pkg::MSHR_W-1:0] req_id;
  logic                           resp_valid;
  logic                           resp_ready;
  logic [mcx_pkg::AXI_DATA_W-1:0] resp_data;
  logic                           resp_last;
  logic                           resp_error;
  logic [    mcx_pkg::MSHR_W-1:0] resp_id;

  modport client(
      output req_valid,
      output req_addr,
      output req_beats,
      output req_id,
      output resp_ready,
      input req_ready,
      input resp_valid,
      input resp_data,
      input resp_last,
      input resp_error,
      input resp_id
  );

  modport server(
      input req_valid,
      input req_addr,
      input req_beats,
      input req_id,
      input resp_ready,
      output req_ready,
      output resp_valid,
      output resp_data,
      output resp_last,
      output resp_error,
      output resp_id
  );

  modport monitor(
      input req_valid,
      input req_addr,
      input req_beats,
      input req_id,
      input resp_ready,
      input req_ready,
      input resp_valid,
      input resp_data,
      input resp_last,
      input resp_error,
      input resp_id
  );

endinterface
