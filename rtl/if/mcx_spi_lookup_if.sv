// SPI table bucket access for the insert engine

interface mcx_spi_lookup_if;

  localparam int unsigned Tables = 2;
  localparam int unsigned EntryWidth = 1 + mcx_pkg::TENANT_W + $bits(
      mcx_pkg::spi_t
  ) + mcx_pkg::SA_W;
  localparam int unsigned BucketWidth = mcx_pkg::SPI_WAYS * EntryWidth;

  // A read fetches both tables at once, a write stores one bucket of one table
  logic                                              table_ready;
  logic                                              req_valid;
  logic                                              req_grant;
  logic                                              req_write;
  logic                                              req_write_table;
  logic [     Tables-1:0][mcx_pkg::SPI_BUCKET_W-1:0] req_bucket;
  logic [BucketWidth-1:0]                            req_data;
  logic                                              resp_valid;
  logic [     Tables-1:0][          BucketWidth-1:0] resp_bucket;

  modport client(
      input table_ready,
      output req_valid,
      input req_grant,
      output req_write,
      output req_write_table,
      output req_bucket,
      output req_data,
      input resp_valid,
      input resp_bucket
  );

  modport server(
      output table_ready,
      input req_valid,
      output req_grant,
      input req_write,
      input req_write_table,
      input req_bucket,
      input req_data,
      output resp_valid,
      output resp_bucket
  );

  modport monitor(
      input table_ready,
      input req_valid,
      input req_grant,
      input req_write,
      input req_write_table,
      input req_bucket,
      input req_data,
      input resp_valid,
      input resp_bucket
  );

endinterface
