// Page chain release

interface mcx_page_free_if;

  logic                                         valid;
  logic                                         ready;
  mcx_pkg::page_t                               head;
  mcx_pkg::page_t                               tail;
  logic             [mcx_pkg::PAGE_COUNT_W-1:0] pages;
  mcx_pkg::tenant_t                             tenant;
  mcx_pkg::dir_e                                dir;

  modport source(
      output valid,
      output head,
      output tail,
      output pages,
      output tenant,
      output dir,
      input ready
  );

  modport sink(
      input valid,
      input head,
      input tail,
      input pages,
      input tenant,
      input dir,
      output ready
  );

  modport monitor(
      input valid,
      input head,
      input tail,
      input pages,
      input tenant,
      input dir,
      input ready
  );

endinterface
