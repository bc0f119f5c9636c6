// Cell read port through the crossbar

interface mcx_cell_rd_if #(
    parameter int unsigned SLOTS = 8
);

  localparam int unsigned SlotWidth = $clog2(SLOTS);

  logic           [          SLOTS-1:0]                     req_valid;
  mcx_pkg::page_t [          SLOTS-1:0]                     req_page;
  logic           [          SLOTS-1:0]                     req_cell;
  // Bank of each requested cell, one-hot from a register and zero while the slot is not
  // requesting, because the crossbar match starts from these bits and has no time to decode
  logic           [          SLOTS-1:0][mcx_pkg::BANKS-1:0] req_bank;
  logic           [      SlotWidth-1:0]                     req_head;
  logic           [          SLOTS-1:0]                     req_ack;
  logic                                                     resp_valid;
  logic           [      SlotWidth-1:0]                     resp_slot;
  logic           [mcx_pkg::CELL_W-1:0]                     resp_data;

  modport reader(
      output req_valid,
      output req_page,
      output req_cell,
      output req_bank,
      output req_head,
      input req_ack,
      input resp_valid,
      input resp_slot,
      input resp_data
  );

  modport server(
      input req_valid,
      input req_page,
      input req_cell,
      input req_bank,
      input req_head,
      output req_ack,
      output resp_valid,
      output resp_slot,
      output resp_data
  );

  modport monitor(
      input req_valid,
      input req_page,
      input req_cell,
      input req_bank,
      input req_head,
      input req_ack,
      input resp_valid,
      input resp_slot,
      input resp_data
  );

endinterface
