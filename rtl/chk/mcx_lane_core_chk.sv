// Checkers on the lane suite cores

module mcx_lane_core_chk
  import mcx_pkg::*;
#(
    parameter int unsigned ORDER_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    input logic     job_valid,
    input logic     job_ready,
    input logic     job_chacha,
    input pkt_len_t job_text_bytes,

    input logic         in_valid,
    input logic         in_ready,
    input block_t       in_block,
    input logic   [4:0] in_bytes,
    input logic         in_last,

    input logic         out_valid,
    input logic         out_ready,
    input block_t       out_block,
    input logic   [4:0] out_bytes,
    input logic         out_last,

    input logic   tag_valid,
    input logic   tag_ready,
    input block_t tag_value,

    input logic gcm_job_valid,
    input logic gcm_job_ready,
    input logic chacha_job_valid,
    input logic chacha_job_ready,
    input logic gcm_in_valid,
    input logic gcm_in_ready,
    input logic chacha_in_valid,
    input logic chacha_in_ready,
    input logic gcm_out_valid,
    input logic gcm_out_ready,
    input logic chacha_out_valid,
    input logic chacha_out_ready,
    input logic gcm_tag_valid,
    input logic gcm_tag_ready,
    input logic chacha_tag_valid,
    input logic chacha_tag_ready
);

  localparam int unsigned BLOCK_BYTES = 16;

  typedef struct {
    bit chacha;
    int blocks;
  } order_t;

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic job_fire;
  logic in_fire;
  logic out_fire;
  logic tag_fire;
  logic gcm_job_fire;
  logic chacha_job_fire;

  assign job_fire = job_valid && job_ready;
  assign in_fire = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;
  assign tag_fire = tag_valid && tag_ready;
  assign gcm_job_fire = gcm_job_valid && gcm_job_ready;
  assign chacha_job_fire = chacha_job_valid && chacha_job_ready;

  // Handshakes
  mcx_valid_ready_chk #(
      .WIDTH(1 + PKT_LEN_W)
  ) u_job_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (job_valid),
      .ready  (job_ready),
      .payload({job_chacha, job_text_bytes})
  );

  mcx_valid_ready_chk #(
      .WIDTH(AES_BLOCK_W + 5 + 1)
  ) u_in_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (in_valid),
      .ready  (in_ready),
      .payload({in_block, in_bytes, in_last})
  );

  mcx_valid_ready_chk #(
      .WIDTH(AES_BLOCK_W + 5 + 1)
  ) u_out_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (out_valid),
      .ready  (out_ready),
      .payload({out_block, out_bytes, out_last})
  );

  mcx_valid_ready_chk #(
      .WIDTH(AES_BLOCK_W)
  ) u_tag_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (tag_valid),
      .ready  (tag_ready),
      .payload(tag_value)
  );

  // Ports in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !job_ready && !in_ready && !out_valid && !tag_valid)
  else $error("a port offers a transfer in reset");

  // Each job enters exactly the core of its suite
  a_job_steer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      gcm_job_fire == (job_fire && !job_chacha) && chacha_job_fire == (job_fire && job_chacha))
  else $error("job of suite %0b entered the wrong core", job_chacha);

  // A core offered a job keeps its ready until a job of its own, so the offer is never withdrawn
  a_gcm_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rst_n && gcm_job_ready && !gcm_job_fire |=> gcm_job_ready)
  else $error("AES-GCM core dropped its job ready without a job");

  a_chacha_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rst_n && chacha_job_ready && !chacha_job_fire |=> chacha_job_ready)
  else $error("ChaCha20-Poly1305 core dropped its job ready without a job");

  // At most one core moves at each point
  a_one_core_in :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(gcm_in_valid && chacha_in_valid))
  else $error("text block offered to both cores");

  a_one_core_out :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(gcm_out_valid && gcm_out_ready && chacha_out_valid && chacha_out_ready))
  else $error("text blocks taken from both cores in one cycle");

  a_one_core_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(gcm_tag_valid && gcm_tag_ready && chacha_tag_valid && chacha_tag_ready))
  else $error("tags taken from both cores in one cycle");

  // Job order model

  // Keep the jobs in order at every point and hold each transfer to the oldest job there, with
  // the block count that its length gives
  order_t in_jobs[$];
  order_t out_jobs[$];
  bit tag_jobs[$];
  int in_blocks;
  int out_blocks;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_jobs.delete();
      out_jobs.delete();
      tag_jobs.delete();
      in_blocks  = 0;
      out_blocks = 0;
    end else if (reset_seen) begin
      if (in_fire) begin
        if (in_jobs.size() == 0) begin
          $error("text block in with no job taking text");
        end else begin
          assert (chacha_in_valid == in_jobs[0].chacha && gcm_in_valid == !in_jobs[0].chacha)
          else $error("text block in sent to the core of the other suite");
          assert (in_last == (in_blocks + 1 == in_jobs[0].blocks))
          else
            $error(
                "text in block %0d of %0d has last %0b", in_blocks + 1, in_jobs[0].blocks, in_last
            );
          in_blocks++;
          if (in_last || in_blocks == in_jobs[0].blocks) begin
            void'(in_jobs.pop_front());
            in_blocks = 0;
          end
        end
      end

      if (out_fire) begin
        if (out_jobs.size() == 0) begin
          $error("text block out with no job giving text");
        end else begin
          assert ((out_jobs[0].chacha ? chacha_out_ready : gcm_out_ready) &&
                  !(out_jobs[0].chacha ? gcm_out_ready : chacha_out_ready))
          else $error("text block out taken from the core of a later job");
          assert (out_last == (out_blocks + 1 == out_jobs[0].blocks))
          else
            $error(
                "text out block %0d of %0d has last %0b",
                out_blocks + 1,
                out_jobs[0].blocks,
                out_last
            );
          out_blocks++;
          if (out_last || out_blocks == out_jobs[0].blocks) begin
            void'(out_jobs.pop_front());
            out_blocks = 0;
          end
        end
      end

      if (tag_fire) begin
        if (tag_jobs.size() == 0) begin
          $error("tag with no job outstanding");
        end else begin
          assert ((tag_jobs[0] ? chacha_tag_ready : gcm_tag_ready) &&
                  !(tag_jobs[0] ? gcm_tag_ready : chacha_tag_ready))
          else $error("tag taken from the core of a later job");
          void'(tag_jobs.pop_front());
        end
      end

      if (job_fire) begin
        order_t entry;
        entry.chacha = job_chacha;
        entry.blocks = (int'(job_text_bytes) + BLOCK_BYTES - 1) / BLOCK_BYTES;
        tag_jobs.push_back(job_chacha);
        if (entry.blocks != 0) begin
          in_jobs.push_back(entry);
          out_jobs.push_back(entry);
        end
      end

      // Order FIFOs never overflow
      assert (in_jobs.size() <= ORDER_DEPTH && out_jobs.size() <= ORDER_DEPTH &&
              tag_jobs.size() <= ORDER_DEPTH)
      else
        $error(
            "%0d, %0d and %0d jobs at the order points, above %0d",
            in_jobs.size(),
            out_jobs.size(),
            tag_jobs.size(),
            ORDER_DEPTH
        );
    end
  end

endmodule

bind mcx_lane_core mcx_lane_core_chk #(
    .ORDER_DEPTH(ORDER_DEPTH)
) u_lane_core_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_valid       (job_valid),
    .job_ready       (job_ready),
    .job_chacha      (job_chacha),
    .job_text_bytes  (job_text_bytes),
    .in_valid        (in_valid),
    .in_ready        (in_ready),
    .in_block        (in_block),
    .in_bytes        (in_bytes),
    .in_last         (in_last),
    .out_valid       (out_valid),
    .out_ready       (out_ready),
    .out_block       (out_block),
    .out_bytes       (out_bytes),
    .out_last        (out_last),
    .tag_valid       (tag_valid),
    .tag_ready       (tag_ready),
    .tag_value       (tag_value),
    .gcm_job_valid   (gcm_job_valid),
    .gcm_job_ready   (gcm_job_ready),
    .chacha_job_valid(chacha_job.valid),
    .chacha_job_ready(chacha_job.ready),
    .gcm_in_valid    (gcm_in_valid),
    .gcm_in_ready    (gcm_in_ready),
    .chacha_in_valid (chacha_in.valid),
    .chacha_in_ready (chacha_in.ready),
    .gcm_out_valid   (gcm_out_valid),
    .gcm_out_ready   (gcm_out_ready),
    .chacha_out_valid(chacha_out.valid),
    .chacha_out_ready(chacha_out.ready),
    .gcm_tag_valid   (gcm_tag_valid),
    .gcm_tag_ready   (gcm_tag_ready),
    .chacha_tag_valid(chacha_tag.valid),
    .chacha_tag_ready(chacha_tag.ready)
);
