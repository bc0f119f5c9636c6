// Packet release from commit to an egress port

interface mcx_release_if;

  // Release, held until ready; fully_written may rise while it waits
  logic                                                                       valid;
  logic                                                                       ready;
  mcx_pkg::tag_t                                                              tag;
  mcx_pkg::tag_gen_t                                                          gen;
  mcx_pkg::page_t                                                             head;
  mcx_pkg::page_t                                                             tail;
  logic                  [mcx_pkg::PAGE_COUNT_W-1:0]                          pages;
  mcx_pkg::pkt_len_t                                                          length;
  mcx_pkg::pkt_len_t                                                          out_length;
  mcx_pkg::tenant_t                                                           tenant;
  mcx_pkg::dir_e                                                              dir;
  mcx_pkg::sa_t                                                               sa;
  logic                                                                       sa_valid;
  mcx_pkg::host_status_e                                                      host_status;
  mcx_pkg::lane_t                                                             lane;
  logic                                                                       fully_written;

  // Output fully written (lane done) and lane write progress
  logic                                                                       written_valid;
  mcx_pkg::tag_t                                                              written_tag;
  mcx_pkg::tag_t         [       mcx_pkg::LANES-1:0]                          lane_tag;
  logic                  [       mcx_pkg::LANES-1:0][mcx_pkg::PAGE_COUNT_W:0] lane_cells;

  // Egress feedback
  logic                                                                       started;
  mcx_pkg::tag_t                                                              started_tag;
  mcx_pkg::tag_gen_t                                                          started_gen;
  logic                                                                       sent_valid;
  mcx_pkg::dir_e                                                              sent_dir;
  mcx_pkg::pkt_len_t                                                          sent_length;

  modport source(
      output valid,
      output tag,
      output gen,
      output head,
      output tail,
      output pages,
      output length,
      output out_length,
      output tenant,
      output dir,
      output sa,
      output sa_valid,
      output host_status,
      output lane,
      output fully_written,
      output written_valid,
      output written_tag,
      output lane_tag,
      output lane_cells,
      input ready,
      input started,
      input started_tag,
      input started_gen,
      input sent_valid,
      input sent_dir,
      input sent_length
  );

  modport sink(
      input valid,
      input tag,
      input gen,
      input head,
      input tail,
      input pages,
      input length,
      input out_length,
      input tenant,
      input dir,
      input sa,
      input sa_valid,
      input host_status,
      input lane,
      input fully_written,
      input written_valid,
      input written_tag,
      input lane_tag,
      input lane_cells,
      output ready,
      output started,
      output started_tag,
      output started_gen,
      output sent_valid,
      output sent_dir,
      output sent_length
  );

  modport monitor(
      input valid,
      input tag,
      input gen,
      input head,
      input tail,
      input pages,
      input length,
      input out_length,
      input tenant,
      input dir,
      input sa,
      input sa_valid,
      input host_status,
      input lane,
      input fully_written,
      input written_valid,
      input written_tag,
      input lane_tag,
      input lane_cells,
      input ready,
      input started,
      input started_tag,
      input started_gen,
      input sent_valid,
      input sent_dir,
      input sent_length
  );

endinterface
