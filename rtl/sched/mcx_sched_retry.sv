// Pending list retry
module mcx_sched_retry
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic    start_valid,
    output logic    start_ready,
    input  tenant_t start_tenant,

    output list_t pending_list,
    input  logic  pending_nonempty,

    output logic      want,
    input  logic      granted,
    input  pkt_desc_t read_desc,

    mcx_desc_if.source retry
);

  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);

  logic active;
  tenant_t tenant;
  logic read_pending;
  logic [OutCountWidth-1:0] out_count;
  // Credits keep the output from filling, and the checker sees the ready
  // verilator lint_off UNUSEDSIGNAL
  logic out_ready;
  // verilator lint_on UNUSEDSIGNAL

  // Send only the head packet of the list on each request. The cache asks once its tenant has
  // room under the MSHR cap, so that packet can never park again, and a second one could park
  // behind packets that joined the list meanwhile, out of the order of its SA.
  assign start_ready = !active;
  assign pending_list = list_t'(PENDING_BASE) + list_t'(tenant_t'(active ? tenant : start_tenant));
  assign want = active && pending_nonempty &&
      (out_count + OutCountWidth'(read_pending)) < OutCountWidth'(OutDepth);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      tenant <= '0;
      read_pending <= 1'b0;
    end else begin
      read_pending <= granted;
      if (!active) begin
        if (start_valid && pending_nonempty) begin
          active <= 1'b1;
          tenant <= start_tenant;
        end
      end else if (!pending_nonempty || granted) begin
        active <= 1'b0;
      end
    end
  end

  mcx_fifo #(
      .WIDTH($bits(pkt_desc_t)),
      .DEPTH(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_ready (out_ready),
      .in_data  (read_desc),
      .out_valid(retry.valid),
      .out_ready(retry.ready),
      .out_data (retry.desc),
      .count    (out_count)
  );

endmodule
