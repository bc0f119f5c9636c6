// Counter array read-modify-write
module mcx_stats_rmw #(
    parameter int unsigned DEPTH = 1056,
    parameter int unsigned WIDTH = 896,
    parameter int unsigned PAYLOAD_W = 8,
    parameter bit CLEAR_ON_RESET = 1'b0,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Update stream, never stalled
    input logic                 update_valid,
    input logic [AddrWidth-1:0] update_addr,
    input logic [PAYLOAD_W-1:0] update_payload,

    // Arithmetic done by the owner between the stages
    output logic [    WIDTH-1:0] s1_base,
    output logic [PAYLOAD_W-1:0] s1_payload,
    input  logic [    WIDTH-1:0] s1_next,
    output logic                 s2_valid,
    output logic [AddrWidth-1:0] s2_addr,
    output logic [    WIDTH-1:0] s2_next,
    output logic [PAYLOAD_W-1:0] s2_payload,
    input  logic [    WIDTH-1:0] s2_final,

    // Snapshot reads and whole-word loads
    input  logic                 side_read_valid,
    output logic                 side_read_ready,
    input  logic [AddrWidth-1:0] side_read_addr,
    output logic                 side_resp_valid,
    output logic [    WIDTH-1:0] side_resp_data,
    input  logic                 load_valid,
    output logic                 load_ready,
    input  logic [AddrWidth-1:0] load_addr,
    input  logic [    WIDTH-1:0] load_data,

    output logic cleared
);

  localparam logic [AddrWidth-1:0] LastAddr = AddrWidth'(DEPTH - 1);

  logic                 s1_valid;
  logic [AddrWidth-1:0] s1_addr;
  logic                 s3_valid;
  logic [AddrWidth-1:0] s3_addr;
  logic [    WIDTH-1:0] s3_data;
  logic [    WIDTH-1:0] read_data;
  logic                 ram_ren;
  logic [AddrWidth-1:0] ram_raddr;
  logic                 ram_wen;
  logic [AddrWidth-1:0] ram_waddr;
  logic [    WIDTH-1:0] ram_wdata;
  logic                 side_fire;
  logic                 side_hit_q;
  logic                 load_fire;
  logic [AddrWidth-1:0] clear_addr;

  // Read port: updates first, snapshots in the gaps
  assign side_fire = side_read_valid && side_read_ready;
  assign side_read_ready = cleared && !update_valid && !(s1_valid && s1_addr == side_read_addr);
  assign ram_ren = update_valid || side_fire;
  assign ram_raddr = update_valid ? update_addr : side_read_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      side_resp_valid <= 1'b0;
    end else begin
      s1_valid <= update_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid || load_fire;
      side_resp_valid <= side_fire;
    end
  end

  always_ff @(posedge clk) begin
    s1_addr <= update_addr;
    s1_payload <= update_payload;
    s2_addr <= s1_addr;
    s2_next <= s1_next;
    s2_payload <= s1_payload;
    s3_addr <= s2_valid ? s2_addr : load_addr;
    s3_data <= s2_valid ? s2_final : load_data;
    side_hit_q <= s2_valid && s2_addr == side_read_addr;
  end

  // Forward the two writes the read could not see, a load among them. A load in this cycle goes
  // to the update in stage 1 too, because its write would otherwise land on the load.
  always_comb begin
    s1_base = read_data;
    if (s3_valid && s3_addr == s1_addr) begin
      s1_base = s3_data;
    end
    if (s2_valid && s2_addr == s1_addr) begin
      s1_base = s2_final;
    end
    if (load_fire && load_addr == s1_addr) begin
      s1_base = load_data;
    end
  end

  // A snapshot that met a write in flight takes it, now held in stage 3
  assign side_resp_data = side_hit_q ? s3_data : read_data;

  // Write port: updates first, then the reset sweep, then loads
  assign load_ready = cleared && !s2_valid;
  assign load_fire = load_valid && load_ready;
  always_comb begin
    ram_wen   = 1'b0;
    ram_waddr = load_addr;
    ram_wdata = load_data;
    if (s2_valid) begin
      ram_wen   = 1'b1;
      ram_waddr = s2_addr;
      ram_wdata = s2_final;
    end else if (!cleared) begin
      ram_wen   = 1'b1;
      ram_waddr = clear_addr;
      ram_wdata = '0;
    end else if (load_valid) begin
      ram_wen = 1'b1;
    end
  end

  // Reset sweep
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleared <= !CLEAR_ON_RESET;
      clear_addr <= '0;
    end else if (!cleared && !s2_valid) begin
      clear_addr <= clear_addr + 1'b1;
      if (clear_addr == LastAddr) begin
        cleared <= 1'b1;
      end
    end
  end

  mcx_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .ren  (ram_ren),
      .raddr(ram_raddr),
      .rdata(read_data),
      .wen  (ram_wen),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

endmodule
