// Egress cell read adapter

module mcx_egress_rd
  import mcx_pkg::*;
#(
    parameter  int unsigned READ_SLOTS = 8,
    localparam int unsigned SlotWidth  = $clog2(READ_SLOTS)
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            req_valid,
    output logic                                            req_ready,
    input  page_t                                           req_page,
    input  logic                                            req_cell,
    output logic                                            cell_valid,
    input  logic                                            cell_ready,
    output logic                 [              CELL_W-1:0] cell_data,
    output logic                 [$clog2(READ_SLOTS+1)-1:0] cells_ready,
           mcx_cell_rd_if.reader                            cell_rd
);

  localparam int unsigned CountWidth = $clog2(READ_SLOTS + 1);

  logic [READ_SLOTS-1:0] asking;
  logic [READ_SLOTS-1:0] full;
  page_t [READ_SLOTS-1:0] pages;
  logic [READ_SLOTS-1:0] cells;
  logic [READ_SLOTS-1:0][BANKS-1:0] banks;
  logic [SlotWidth-1:0] alloc;
  logic [SlotWidth-1:0] head;
  logic [CountWidth-1:0] used;
  logic push;
  logic read;
  logic pass;
  logic direct;
  logic cell_held;
  logic passed;
  logic [CELL_W-1:0] read_data;
  logic [CELL_W-1:0] held_data;
  logic [CELL_W-1:0] pass_data;

  // Slots are handed out in ring order and drained in the same order
  assign req_ready = used != CountWidth'(READ_SLOTS);
  assign push = req_valid && req_ready;
  assign read = full[head] && (!cell_held || cell_ready);

  // A response for the head slot goes straight to the output when the output is free
  assign pass = cell_rd.resp_valid && cell_rd.resp_slot == head && !full[head] &&
      (!cell_held || cell_ready);

  // Offer that response in its own cycle while no cell is held, so its first beat can leave at
  // once. The pass register still takes it for the beats that follow. The term leaves out
  // cell_ready, which depends on it.
  assign direct = cell_rd.resp_valid && cell_rd.resp_slot == head && !full[head] && !cell_held;
  assign cell_valid = cell_held || direct;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asking <= '0;
      banks <= '0;
      full <= '0;
      alloc <= '0;
      head <= '0;
      used <= '0;
      cell_held <= 1'b0;
    end else begin
      for (int s = 0; s < READ_SLOTS; s++) begin
        if (push && alloc == SlotWidth'(s)) begin
          asking[s] <= 1'b1;
          banks[s]  <= BANKS'(1) << cell_bank(req_page, req_cell);
        end else if (cell_rd.req_ack[s]) begin
          asking[s] <= 1'b0;
          banks[s]  <= '0;
        end
        if (cell_rd.resp_valid && cell_rd.resp_slot == SlotWidth'(s) && !pass) begin
          full[s] <= 1'b1;
        end else if (read && head == SlotWidth'(s)) begin
          full[s] <= 1'b0;
        end
      end
      if (push) begin
        alloc <= alloc + 1'b1;
      end
      if (read || pass) begin
        head <= head + 1'b1;
      end
      used <= used + CountWidth'(push) - CountWidth'(read || pass);
      cell_held <= read || (pass && !(direct && cell_ready)) || (cell_held && !cell_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed <= 1'b0;
    end else if (read || pass) begin
      passed <= pass;
    end
  end

  always_ff @(posedge clk) begin
    if (pass) begin
      pass_data <= cell_rd.resp_data;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      pages[alloc] <= req_page;
      cells[alloc] <= req_cell;
    end
  end

  assign cell_rd.req_valid = asking;
  assign cell_rd.req_page  = pages;
  assign cell_rd.req_cell  = cells;
  assign cell_rd.req_bank  = banks;
  assign cell_rd.req_head  = head;

  // Cells wait here in slot order
  mcx_ram_1r1w #(
      .DEPTH(READ_SLOTS),
      .WIDTH(CELL_W)
  ) u_cells (
      .clk  (clk),
      .ren  (read),
      .raddr(head),
      .rdata(read_data),
      .wen  (cell_rd.resp_valid && !pass),
      .waddr(cell_rd.resp_slot),
      .wdata(cell_rd.resp_data)
  );

  mcx_commit_hold #(
      .WIDTH(CELL_W)
  ) u_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .read (read),
      .rdata(read_data),
      .data (held_data)
  );

  assign cell_data = !cell_held ? cell_rd.resp_data : passed ? pass_data : held_data;

  assign cells_ready = CountWidth'($countones(full)) + CountWidth'(cell_held);

endmodule
