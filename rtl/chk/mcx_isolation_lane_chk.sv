// Tenant isolation checker, lane side
module mcx_isolation_lane_chk
  import mcx_pkg::*;
  import mcx_isolation_chk_pkg::*;
  import mcx_chacha_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             job_valid,
    input logic                             job_ready,
    input page_t                            job_head,
    input key_material_t                    job_keys,
    input logic                             core_job_valid,
    input logic                             core_job_ready,
    input logic                             core_job_chacha,
    input logic          [CHACHA_KEY_W-1:0] core_job_key
);

  typedef struct {
    bit                      known;
    page_t                   head;
    logic [CHACHA_KEY_W-1:0] chacha_key;
  } core_key_t;

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // ChaCha20 key that each job taken by the lane must bring into the core key slots, in job order
  core_key_t core_keys[$];

  // Match every job taken by the lane with the context read for its own packet
  always @(posedge clk) begin
    if (!rst_n) begin
      core_keys.delete();
    end else if (reset_seen) begin
      if (core_job_valid && core_job_ready) begin
        if (core_keys.size() == 0) begin
          $error("core job with no lane job before it");
        end else begin
          assert (!core_job_chacha || !core_keys[0].known ||
                  core_job_key == core_keys[0].chacha_key)
          else
            $error(
                "ChaCha20 key slot of the job for page %0d loaded with a key of another context",
                core_keys[0].head
            );
          void'(core_keys.pop_front());
        end
      end

      if (job_valid && job_ready) begin
        if (!reads.exists(job_head)) begin
          $error("lane job for page %0d without a context read", job_head);
          core_keys.push_back('{known: 1'b0, head: job_head, chacha_key: '0});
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
          core_keys.push_back(
              '{known: 1'b1, head: job_head,
              chacha_key: {reads[job_head].round_keys[0], reads[job_head].round_keys[1]}});
          reads.delete(job_head);
        end
      end
    end
  end

endmodule
