// Tenant isolation checker, lane side
module mcx_isolation_lane_chk
  import mcx_pkg::*;
  import mcx_isolation_chk_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          job_valid,
    input logic          job_ready,
    input page_t         job_head,
    input key_material_t job_keys
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Match every job taken by the lane with the context read for its own packet
  always @(posedge clk) begin
    if (rst_n && reset_seen && job_valid && job_ready) begin
      if (!reads.exists(job_head)) begin
        $error("lane job for page %0d without a context read", job_head);
      end else begin
        assert (reads[job_head].ctx_valid &&
                reads[job_head].ctx_tenant == reads[job_head].packet_tenant)
        else
          $error(
              "lane job of tenant %0d uses a context of tenant %0d",
              reads[job_head].packet_tenant,
              reads[job_head].ctx_tenant
          );
        assert (job_keys.round_keys == reads[job_head].round_keys &&
                job_keys.h_powers == reads[job_head].h_powers)
        else $error("lane job for page %0d carries keys of another context", job_head);
        reads.delete(job_head);
      end
    end
  end

endmodule
