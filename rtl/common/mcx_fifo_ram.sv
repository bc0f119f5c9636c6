// RAM FIFO with registered output
module mcx_fifo_ram
  import mcx_ram_macro_pkg::*;
#(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 1024,
    parameter bit BYPASS = 1'b0,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [     WIDTH-1:0] in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [     WIDTH-1:0] out_data,
    output logic [CountWidth-1:0] count
);

  // The prefetch buffer covers the read latency with one word to spare, so reads are issued from
  // registered state only and out_ready reaches no RAM pin.
  localparam int unsigned PrefetchDepth = 3;
  localparam int unsigned PrefetchCountWidth = $clog2(PrefetchDepth + 1);
  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam logic [AddrWidth-1:0] LastWord = AddrWidth'(DEPTH - 1);

  logic push;
  logic pop;
  logic bypass;
  logic ram_push;
  logic read_issue;
  logic read_pending;
  logic [AddrWidth-1:0] write_addr;
  logic [AddrWidth-1:0] read_addr;
  logic [CountWidth-1:0] stored;
  logic [WIDTH-1:0] read_data;
  // verilator lint_off UNUSEDSIGNAL
  logic prefetch_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic [PrefetchCountWidth-1:0] prefetch_count;
  logic prefetch_push;
  logic [WIDTH-1:0] prefetch_data;

  // Handshakes
  assign in_ready = count != CountWidth'(DEPTH);
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // A word skips the RAM while the RAM holds none and no read is in flight, so it leaves in the
  // next cycle, as from a flop FIFO. Every older word is then in the prefetch buffer already.
  assign bypass = BYPASS && push && stored == '0 && !read_pending &&
      prefetch_count != PrefetchCountWidth'(PrefetchDepth);
  assign ram_push = push && !bypass;

  // Read ahead while the buffer has room for the words in flight
  assign read_issue = stored != '0 &&
      ({1'b0, prefetch_count} + (PrefetchCountWidth + 1)'(read_pending)) <
      (PrefetchCountWidth + 1)'(PrefetchDepth);

  // Addresses and counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_addr <= '0;
      read_addr <= '0;
      stored <= '0;
      read_pending <= 1'b0;
      count <= '0;
    end else begin
      if (ram_push) begin
        write_addr <= write_addr == LastWord ? '0 : write_addr + 1'b1;
      end
      if (read_issue) begin
        read_addr <= read_addr == LastWord ? '0 : read_addr + 1'b1;
      end
      stored <= stored + CountWidth'(ram_push) - CountWidth'(read_issue);
      read_pending <= read_issue;
      count <= count + CountWidth'(push) - CountWidth'(pop);
    end
  end

  mcx_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .ren  (read_issue),
      .raddr(read_addr),
      .rdata(read_data),
      .wen  (ram_push),
      .waddr(write_addr),
      .wdata(in_data)
  );

  // Read data never outlives a reset, because read_pending is cleared with the buffer
  assign prefetch_push = read_pending || bypass;
  assign prefetch_data = bypass ? in_data : read_data;

  // The read-ahead rule keeps a slot free for every word in flight. A wide buffer is split into
  // slices that move together, so that each stays under the flop array limit, because a macro
  // cannot serve as a prefetch stage.
  localparam int unsigned SliceWidth = FlopBitsMax / PrefetchDepth;
  localparam int unsigned Slices = ceil_div(WIDTH, SliceWidth);

  for (genvar s = 0; s < Slices; s++) begin : g_prefetch
    localparam int unsigned Low = s * SliceWidth;
    localparam int unsigned Width = WIDTH - Low < SliceWidth ? WIDTH - Low : SliceWidth;

    // Every slice holds the same words, so the first one speaks for all
    // verilator lint_off UNUSEDSIGNAL
    logic slice_valid;
    logic slice_ready;
    logic [PrefetchCountWidth-1:0] slice_count;
    // verilator lint_on UNUSEDSIGNAL

    mcx_fifo #(
        .WIDTH(Width),
        .DEPTH(PrefetchDepth)
    ) u_prefetch (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(prefetch_push),
        .in_ready(slice_ready),
        .in_data(prefetch_data[Low+:Width]),
        .out_valid(slice_valid),
        .out_ready(out_ready),
        .out_data(out_data[Low+:Width]),
        .count(slice_count)
    );

    if (s == 0) begin : g_first
      assign out_valid = slice_valid;
      assign prefetch_ready = slice_ready;
      assign prefetch_count = slice_count;
    end
  end

endmodule
