// Memory write client port

interface mcx_mem_wr_if;

  logic                           req_valid;
  logic                           req_ready;
  logic [mcx_pkg::AXI_ADDR_W-1:0] req_addr;
  logic [ mcx_pkg::AXI_LEN_W-1:0] req_beats;
  logic                           data_valid;
  logic                           data_ready;
  logic [mcx_pkg::AXI_DATA_W-1:0] data;
  logic [mcx_pkg::AXI_STRB_W-1:0] data_strb;
  logic                           data_last;
  logic                           done_valid;
  logic                           done_error;

  modport client(
      output req_valid,
      output req_addr,
      output req_beats,
      output data_valid,
      output data,
      output data_strb,
      output data_last,
      input req_ready,
      input data_ready,
      input done_valid,
      input done_error
  );

  modport server(
      input req_valid,
      input req_addr,
      input req_beats,
      input data_valid,
      input data,
      input data_strb,
      input data_last,
      output req_ready,
      output data_ready,
      output done_valid,
      output done_error
  );

  modport monitor(
      input req_valid,
      input req_addr,
      input req_beats,
      input data_valid,
      input data,
      input data_strb,
      input data_last,
      input req_ready,
      input data_ready,
      input done_valid,
      input done_error
  );

endinterface
