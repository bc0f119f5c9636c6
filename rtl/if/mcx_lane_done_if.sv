// Lane result and write progress

interface mcx_lane_done_if;

  logic                                          done_valid;
  logic                                          done_ready;
  mcx_pkg::lane_done_t                           done;
  // Output cells written from the start of the packet, for one packet at a time
  logic                                          progress_valid;
  mcx_pkg::tag_t                                 progress_tag;
  logic                [mcx_pkg::PAGE_COUNT_W:0] progress_cells;

  modport source(
      output done_valid,
      output done,
      output progress_valid,
      output progress_tag,
      output progress_cells,
      input done_ready
  );

  modport sink(
      input done_valid,
      input done,
      input progress_valid,
      input progress_tag,
      input progress_cells,
      output done_ready
  );

  modport monitor(
      input done_valid,
      input done,
      input progress_valid,
      input progress_tag,
      input progress_cells,
      input done_ready
  );

endinterface
