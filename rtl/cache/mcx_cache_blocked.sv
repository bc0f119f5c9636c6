// Blocked SA indices
module mcx_cache_blocked
  import mcx_pkg::*;
  import mcx_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Read beside the tag read, answered for the item in the read stage
    input  logic take,
    input  sa_t  take_sa,
    input  sa_t  item_sa,
    output logic item_blocked,
    output logic busy,

    // Write-back answers that set or clear a bit
    input  logic wb_valid,
    input  sa_t  wb_sa,
    input  logic wb_block,
    output logic wb_room,

    // SA_ADD of an index
    input logic clear_valid,
    input sa_t  clear_sa
);

  localparam int unsigned Rows = SA_COUNT / BLOCKED_ROW_BITS;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned BitW = $clog2(BLOCKED_ROW_BITS);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueW = $clog2(QueueDepth + 1);

  typedef logic [RowW-1:0] row_t;
  typedef logic [BLOCKED_ROW_BITS-1:0] row_bits_t;

  typedef struct packed {
    sa_t  sa;
    logic block;
    logic from_add;
  } update_t;

  // Row store
  logic ram_ren;
  row_t ram_raddr;
  row_bits_t ram_rdata;
  logic ram_wen;
  row_t ram_waddr;
  row_bits_t ram_wdata;

  // Reset sweep
  logic sweeping;
  row_t sweep_row;

  // Updates waiting for their read-modify-write, oldest first
  update_t [QueueDepth-1:0] queue;
  logic [QueueW-1:0] count;
  logic [QueueW-1:0] adds;
  logic modify;
  logic pop;
  logic [1:0] push_count;
  logic [QueueW-1:0] kept;
  update_t [1:0] push_item;

  // Forwarding for the item in the read stage
  logic take_hit;
  logic take_value;
  logic now_hit;
  logic now_value;
  logic fresh;
  logic forced;
  logic forced_value;
  logic held;

  mcx_ram_1r1w #(
      .DEPTH(Rows),
      .WIDTH(BLOCKED_ROW_BITS)
  ) u_rows (
      .clk  (clk),
      .ren  (ram_ren),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .wen  (ram_wen),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  // Take the read port for the sweep and for the read half of an update, never two updates of
  // one row back to back, because a read returns the old word in the cycle of its write
  assign busy = sweeping || (count != '0 && !modify);
  assign ram_ren = take || busy;
  assign ram_raddr = busy ? queue[0].sa[SA_W-1-:RowW] : take_sa[SA_W-1-:RowW];

  // Write the swept row, or the row read a cycle ago with its bit changed
  always_comb begin
    ram_wen   = sweeping || modify;
    ram_waddr = sweeping ? sweep_row : queue[0].sa[SA_W-1-:RowW];
    ram_wdata = '0;
    if (!sweeping) begin
      ram_wdata = ram_rdata;
      ram_wdata[queue[0].sa[BitW-1:0]] = queue[0].block;
    end
  end

  assign pop = modify && !sweeping;

  // Keep one entry for an SA_ADD, so that room for a write-back never falls while it waits
  assign wb_room = count - adds < QueueW'(QueueDepth - 1);

  // New updates in order: the write-back, then the SA_ADD
  always_comb begin
    push_count = '0;
    push_item  = '0;
    if (wb_valid) begin
      push_item[0] = '{sa: wb_sa, block: wb_block, from_add: 1'b0};
      push_count   = 2'd1;
    end
    if (clear_valid) begin
      push_item[push_count[0]] = '{sa: clear_sa, block: 1'b0, from_add: 1'b1};
      push_count = push_count + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping <= 1'b1;
      sweep_row <= '0;
      count <= '0;
      adds <= '0;
      modify <= 1'b0;
    end else begin
      if (sweeping) begin
        sweep_row <= sweep_row + 1'b1;
        if (sweep_row == '1) begin
          sweeping <= 1'b0;
        end
      end
      modify <= busy && !sweeping;
      count  <= count - QueueW'(pop) + QueueW'(push_count);
      adds   <= adds - QueueW'(pop && queue[0].from_add) + QueueW'(clear_valid);
    end
  end

  // Shift out the finished update and append the new ones behind the rest
  assign kept = count - QueueW'(pop);

  always_ff @(posedge clk) begin
    for (int e = 0; e < QueueDepth - 1; e++) begin
      if (pop) begin
        queue[e] <= queue[e+1];
      end
    end
    for (int e = 0; e < QueueDepth; e++) begin
      if (push_count != '0 && QueueW'(e) == kept) begin
        queue[e] <= push_item[0];
      end
      if (push_count == 2'd2 && QueueW'(e) == kept + 1'b1) begin
        queue[e] <= push_item[1];
      end
    end
  end

  // Latest update of an SA not yet in the rows, queued or arriving now
  always_comb begin
    take_hit   = 1'b0;
    take_value = 1'b0;
    for (int e = 0; e < QueueDepth; e++) begin
      if (QueueW'(e) < count && queue[e].sa == take_sa) begin
        take_hit   = 1'b1;
        take_value = queue[e].block;
      end
    end
    now_hit   = 1'b0;
    now_value = 1'b0;
    for (int p = 0; p < 2; p++) begin
      if (p < int'(push_count) && push_item[p].sa == take_sa) begin
        take_hit   = 1'b1;
        take_value = push_item[p].block;
      end
      if (p < int'(push_count) && push_item[p].sa == item_sa) begin
        now_hit   = 1'b1;
        now_value = push_item[p].block;
      end
    end
  end

  // The row read at the take holds the item's bit for one cycle only, as an update may take
  // the port after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh <= 1'b0;
    end else begin
      fresh <= take;
    end
    if (take) begin
      forced <= take_hit;
      forced_value <= take_value;
    end
    held <= item_blocked;
  end

  always_comb begin
    if (!fresh) begin
      item_blocked = held;
    end else if (forced) begin
      item_blocked = forced_value;
    end else begin
      item_blocked = ram_rdata[item_sa[BitW-1:0]];
    end
    if (now_hit) begin
      item_blocked = now_value;
    end
  end

endmodule
