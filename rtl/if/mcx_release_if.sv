// Packet release from commit to an egress port

interface mcx_release_if;

  logic                                              valid;
  logic                                              ready;
  mcx_pkg::tag_t                                     tag;
  mcx_pkg::page_t                                    head;
  logic                  [mcx_pkg::PAGE_COUNT_W-1:0] pages;
  mcx_pkg::pkt_len_t                                 length;
  mcx_pkg::tenant_t                                  tenant;
  mcx_pkg::dir_e                                     dir;
  mcx_pkg::sa_t                                      sa;
  logic                                              sa_valid;
  mcx_pkg::host_status_e                             host_status;
  logic                                              fully_written;
  logic                                              started;

  modport source(
      output valid,
      output tag,
      output head,
      output pages,
      output length,
      output tenant,
      output dir,
      output sa,
      output sa_valid,
      output host_status,
      output fully_written,
      input ready,
      input started
  );

  modport sink(
      input valid,
      input tag,
      input head,
      input pages,
      input length,
      input tenant,
      input dir,
      input sa,
      input sa_valid,
      input host_status,
      input fully_written,
      output ready,
      output started
  );

  modport monitor(
      input valid,
      input tag,
      input head,
      input pages,
      input length,
      input tenant,
      input dir,
      input sa,
      input sa_valid,
      input host_status,
      input fully_written,
      input ready,
      input started
  );

endinterface
