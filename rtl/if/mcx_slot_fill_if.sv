// Per-slot fields written on fill, install and update

interface mcx_slot_fill_if;

  logic                                               seq_valid;
  logic                                               seq_ready;
  logic                                               stats_valid;
  logic                                               stats_ready;
  mcx_pkg::slot_t                                     slot;
  mcx_pkg::sa_t                                       sa;
  mcx_pkg::tenant_t                                   tenant;
  mcx_pkg::dir_e                                      dir;
  logic                                               from_record;
  logic                                               life_only;
  mcx_pkg::seq_t                                      seq;
  mcx_pkg::replay_window_t                            window;
  logic                                               lease_expired;
  mcx_pkg::life_count_t                               life;
  logic                    [mcx_pkg::COUNTERS*64-1:0] stats;
  mcx_pkg::life_limits_t                              limits;

  modport cache(
      output seq_valid,
      output stats_valid,
      output slot,
      output sa,
      output tenant,
      output dir,
      output from_record,
      output life_only,
      output seq,
      output window,
      output lease_expired,
      output life,
      output stats,
      output limits,
      input seq_ready,
      input stats_ready
  );

  modport seq_unit(
      input seq_valid,
      input slot,
      input sa,
      input tenant,
      input dir,
      input from_record,
      input seq,
      input window,
      input lease_expired,
      output seq_ready
  );

  modport stats_unit(
      input stats_valid,
      input slot,
      input sa,
      input dir,
      input life_only,
      input life,
      input stats,
      input limits,
      output stats_ready
  );

  modport unit_models(
      input seq_valid,
      input stats_valid,
      input slot,
      input sa,
      input tenant,
      input dir,
      input from_record,
      input life_only,
      input seq,
      input window,
      input lease_expired,
      input life,
      input stats,
      input limits,
      output seq_ready,
      output stats_ready
  );

  modport monitor(
      input seq_valid,
      input seq_ready,
      input stats_valid,
      input stats_ready,
      input slot,
      input sa,
      input tenant,
      input dir,
      input from_record,
      input life_only,
      input seq,
      input window,
      input lease_expired,
      input life,
      input stats
  );

endinterface
