// Commit tag allocation and chain link at dispatch

interface mcx_tag_if;

  logic                                               free_valid;
  mcx_pkg::tag_t                                      free_tag;
  logic                                               valid;
  logic                                               ready;
  logic                                               chain_is_sa;
  mcx_pkg::slot_t                                     chain_slot;
  mcx_pkg::tenant_t                                   tenant;
  mcx_pkg::dir_e                                      dir;
  mcx_pkg::sa_t                                       sa;
  logic                                               sa_valid;
  logic                                               version;
  mcx_pkg::dest_e                                     dest;
  mcx_pkg::host_status_e                              host_status;
  mcx_pkg::drop_reason_e                              drop_reason;
  logic                                               to_lane;
  mcx_pkg::lane_t                                     lane;
  logic                                               cut_through_ok;
  mcx_pkg::page_t                                     head;
  mcx_pkg::page_t                                     tail;
  logic                  [ mcx_pkg::PAGE_COUNT_W-1:0] pages;
  mcx_pkg::pkt_len_t                                  length;
  mcx_pkg::pkt_len_t                                  out_length;
  mcx_pkg::seq_t                                      seq;
  logic                  [mcx_pkg::WINDOW_SIZE_W-1:0] window;

  modport source(
      input free_valid,
      input free_tag,
      input ready,
      output valid,
      output chain_is_sa,
      output chain_slot,
      output tenant,
      output dir,
      output sa,
      output sa_valid,
      output version,
      output dest,
      output host_status,
      output drop_reason,
      output to_lane,
      output lane,
      output cut_through_ok,
      output head,
      output tail,
      output pages,
      output length,
      output out_length,
      output seq,
      output window
  );

  modport sink(
      output free_valid,
      output free_tag,
      output ready,
      input valid,
      input chain_is_sa,
      input chain_slot,
      input tenant,
      input dir,
      input sa,
      input sa_valid,
      input version,
      input dest,
      input host_status,
      input drop_reason,
      input to_lane,
      input lane,
      input cut_through_ok,
      input head,
      input tail,
      input pages,
      input length,
      input out_length,
      input seq,
      input window
  );

  modport monitor(
      input free_valid,
      input free_tag,
      input ready,
      input valid,
      input chain_is_sa,
      input chain_slot,
      input tenant,
      input dir,
      input sa,
      input sa_valid,
      input version,
      input dest,
      input host_status,
      input drop_reason,
      input to_lane,
      input lane,
      input cut_through_ok,
      input head,
      input tail,
      input pages,
      input length,
      input out_length,
      input seq,
      input window
  );

endinterface
