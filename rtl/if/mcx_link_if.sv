// Page link ports: chain walk reads and chain writes

interface mcx_link_if;

  logic           rd_valid;
  logic           rd_ready;
  mcx_pkg::page_t rd_page;
  logic           rd_resp_valid;
  mcx_pkg::page_t rd_next;
  logic           wr_valid;
  logic           wr_ready;
  mcx_pkg::page_t wr_page;
  mcx_pkg::page_t wr_next;

  modport walker(
      output rd_valid,
      output rd_page,
      input rd_ready,
      input rd_resp_valid,
      input rd_next
  );

  modport walk_server(
      input rd_valid,
      input rd_page,
      output rd_ready,
      output rd_resp_valid,
      output rd_next
  );

  modport writer(output wr_valid, output wr_page, output wr_next, input wr_ready);

  modport write_server(input wr_valid, input wr_page, input wr_next, output wr_ready);

  modport monitor(
      input rd_valid,
      input rd_ready,
      input rd_page,
      input rd_resp_valid,
      input rd_next,
      input wr_valid,
      input wr_ready,
      input wr_page,
      input wr_next
  );

endinterface
