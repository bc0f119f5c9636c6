// AXI4-Stream beat channel

// Default to the ingress sideband, so that a unit top whose interface ports take the default
// keeps every sideband bit
interface mcx_axis_if #(
    parameter int unsigned USER_W = $bits(mcx_pkg::ingress_user_t)
);

  logic [mcx_pkg::DATA_W-1:0] tdata;
  logic [mcx_pkg::KEEP_W-1:0] tkeep;
  logic                       tlast;
  logic [         USER_W-1:0] tuser;
  logic                       tvalid;
  logic                       tready;

  modport source(
      output tdata,
      output tkeep,
      output tlast,
      output tuser,
      output tvalid,
      input tready
  );

  modport sink(input tdata, input tkeep, input tlast, input tuser, input tvalid, output tready);

  modport monitor(input tdata, input tkeep, input tlast, input tuser, input tvalid, input tready);

endinterface
