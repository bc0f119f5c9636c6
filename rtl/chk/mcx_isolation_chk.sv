// Tenant isolation checker, dispatch side
module mcx_isolation_chk
  import mcx_pkg::*;
  import mcx_isolation_chk_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        read_valid,
    input logic        read_apply,
    input pkt_desc_t   read_desc,
    input crypto_ctx_t read_ctx
);

  // Record the context that each packet read
  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
    end else if (read_valid && read_apply) begin
      reads[read_desc.pkt.head] = '{
          packet_tenant: read_desc.pkt.tenant,
          ctx_tenant: read_ctx.cfg.tenant,
          ctx_valid: read_ctx.cfg.valid,
          round_keys: read_ctx.round_keys,
          h_powers: read_ctx.h_powers
      };
    end
  end

endmodule
