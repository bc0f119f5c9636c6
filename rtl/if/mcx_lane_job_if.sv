// Job handed to one lane at dispatch

interface mcx_lane_job_if;

  logic                         valid;
  logic                         ready;
  mcx_pkg::lane_job_t           job;
  mcx_pkg::key_material_t       keys;
  logic                   [7:0] queued_blocks;

  modport source(output valid, output job, output keys, input ready, input queued_blocks);

  modport sink(input valid, input job, input keys, output ready, output queued_blocks);

  modport monitor(input valid, input job, input keys, input ready, input queued_blocks);

endinterface
