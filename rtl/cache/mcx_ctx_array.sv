// Crypto context array and old-context table
module mcx_ctx_array
  import mcx_pkg::*;
  import mcx_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Dispatch read, fixed latency
    mcx_ctx_rd_if.server dispatch,
    input logic [SLOTS-1:0] versions,

    // Fill, command and write-back access, served in cycles without a dispatch read
    input  logic        access_valid,
    output logic        access_ready,
    input  logic        access_write,
    input  slot_t       access_slot,
    input  crypto_ctx_t access_data,
    output logic        read_valid,
    output crypto_ctx_t read_data,

    // Old-context entries
    input  logic                              old_load,
    input  slot_t                             old_load_slot,
    input  logic        [          PIN_W-1:0] old_load_count,
    input  crypto_ctx_t                       old_load_ctx,
    output logic                              old_free,
    input  logic                              unpin_valid,
    input  slot_t                             unpin_slot,
    input  logic                              unpin_version,
    output logic        [OLD_CTX_ENTRIES-1:0] old_live,
    output slot_t       [OLD_CTX_ENTRIES-1:0] old_slot
);

  localparam int unsigned CtxWidth = $bits(crypto_ctx_t);

  logic ram_enable;
  logic ram_write;
  slot_t ram_slot;
  logic [CtxWidth-1:0] ram_rdata;

  logic dispatch_q;
  logic use_old_q;
  logic access_read_q;

  logic [CtxWidth-1:0] old_rdata;
  logic [PIN_W-1:0] old_count[OLD_CTX_ENTRIES];
  logic [OLD_CTX_W-1:0] free_index;
  logic [OLD_CTX_W-1:0] match_index;
  logic match_found;
  logic [OLD_CTX_W-1:0] unpin_index;
  logic unpin_found;

  // Versions padded to every slot number, so a read by any number stays in range
  logic [2**SLOT_W-1:0] versions_padded;

  // Share the single port, dispatch first
  assign access_ready = !dispatch.req_valid;
  assign ram_enable = dispatch.req_valid || access_valid;
  assign ram_write = !dispatch.req_valid && access_valid && access_write;
  assign ram_slot = dispatch.req_valid ? dispatch.req_slot : access_slot;

  mcx_ram_sp #(
      .DEPTH(SLOTS),
      .WIDTH(CtxWidth)
  ) u_ram (
      .clk  (clk),
      .en   (ram_enable),
      .we   (ram_write),
      .addr (ram_slot),
      .wdata(access_data),
      .rdata(ram_rdata)
  );

  // Old contexts, read with the main array so both answer on the same cycle
  mcx_ram_1r1w #(
      .DEPTH(OLD_CTX_ENTRIES),
      .WIDTH(CtxWidth)
  ) u_old (
      .clk  (clk),
      .ren  (dispatch.req_valid),
      .raddr(match_index),
      .rdata(old_rdata),
      .wen  (old_load && old_load_count != '0),
      .waddr(free_index),
      .wdata(old_load_ctx)
  );

  // Find the old entry of a slot
  always_comb begin
    match_found = 1'b0;
    match_index = '0;
    unpin_found = 1'b0;
    unpin_index = '0;
    free_index = '0;
    old_free = 1'b0;
    for (int e = OLD_CTX_ENTRIES - 1; e >= 0; e--) begin
      if (old_live[e] && old_slot[e] == dispatch.req_slot) begin
        match_found = 1'b1;
        match_index = OLD_CTX_W'(e);
      end
      if (old_live[e] && old_slot[e] == unpin_slot) begin
        unpin_found = 1'b1;
        unpin_index = OLD_CTX_W'(e);
      end
      if (!old_live[e]) begin
        old_free   = 1'b1;
        free_index = OLD_CTX_W'(e);
      end
    end
  end

  assign versions_padded = (2 ** SLOT_W)'(versions);

  // Dispatch pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dispatch_q <= 1'b0;
      access_read_q <= 1'b0;
      dispatch.resp_valid <= 1'b0;
    end else begin
      dispatch_q <= dispatch.req_valid;
      access_read_q <= access_valid && access_ready && !access_write;
      dispatch.resp_valid <= dispatch_q;
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch.req_valid) begin
      use_old_q <= versions_padded[dispatch.req_slot] != dispatch.req_version && match_found;
    end
    if (dispatch_q) begin
      dispatch.resp_ctx <= crypto_ctx_t'(use_old_q ? old_rdata : ram_rdata);
    end
  end

  assign read_valid = access_read_q;
  assign read_data  = crypto_ctx_t'(ram_rdata);

  // Old entries live while old-version packets remain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < OLD_CTX_ENTRIES; e++) begin
        old_live[e] <= 1'b0;
      end
    end else begin
      if (unpin_valid && unpin_found && versions_padded[unpin_slot] != unpin_version) begin
        old_count[unpin_index] <= old_count[unpin_index] - 1'b1;
        if (old_count[unpin_index] == PIN_W'(1)) begin
          old_live[unpin_index] <= 1'b0;
        end
      end
      if (old_load && old_load_count != '0) begin
        old_live[free_index]  <= 1'b1;
        old_slot[free_index]  <= old_load_slot;
        old_count[free_index] <= old_load_count;
      end
    end
  end

endmodule
