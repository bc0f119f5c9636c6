// Page link read and write port

interface mcx_link_if;

  logic           wr_valid;
  mcx_pkg::page_t wr_page;
  mcx_pkg::page_t wr_next;
  logic           rd_valid;
  mcx_pkg::page_t rd_page;
  mcx_pkg::page_t rd_next;

  modport client(
      output wr_valid,
      output wr_page,
      output wr_next,
      output rd_valid,
      output rd_page,
      input rd_next
  );

  modport server(
      input wr_valid,
      input wr_page,
      input wr_next,
      input rd_valid,
      input rd_page,
      output rd_next
  );

  modport monitor(
      input wr_valid,
      input wr_page,
      input wr_next,
      input rd_valid,
      input rd_page,
      input rd_next
  );

endinterface
