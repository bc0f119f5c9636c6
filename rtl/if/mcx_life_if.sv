// Lifetime counts read and written at dispatch

interface mcx_life_if;

  // Read, answered on the next cycle
  logic                 req_valid;
  mcx_pkg::slot_t       req_slot;
  logic                 resp_valid;
  mcx_pkg::life_count_t resp_count;

  // Outbound charge or expiry, with the events it raises
  logic                 write_valid;
  mcx_pkg::slot_t       write_slot;
  mcx_pkg::life_count_t write_count;
  logic                 write_soft_crossed;
  logic                 write_hard_crossed;
  logic                 write_seq_overflow;
  mcx_pkg::tenant_t     write_tenant;
  mcx_pkg::sa_t         write_sa;

  modport client(
      output req_valid,
      output req_slot,
      input resp_valid,
      input resp_count,
      output write_valid,
      output write_slot,
      output write_count,
      output write_soft_crossed,
      output write_hard_crossed,
      output write_seq_overflow,
      output write_tenant,
      output write_sa
  );

  modport server(
      input req_valid,
      input req_slot,
      output resp_valid,
      output resp_count,
      input write_valid,
      input write_slot,
      input write_count,
      input write_soft_crossed,
      input write_hard_crossed,
      input write_seq_overflow,
      input write_tenant,
      input write_sa
  );

  modport monitor(
      input req_valid,
      input req_slot,
      input resp_valid,
      input resp_count,
      input write_valid,
      input write_slot,
      input write_count,
      input write_soft_crossed,
      input write_hard_crossed,
      input write_seq_overflow,
      input write_tenant,
      input write_sa
  );

endinterface
