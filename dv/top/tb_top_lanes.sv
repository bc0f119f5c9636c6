// Lane use per SA

module tb_top_lanes
  import mcx_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  typedef struct {
    int     lane;
    dir_e   dir;
    spi_t   spi;
    bit     chacha;
    longint start_cycle;
  } job_t;

  job_t held[int];
  longint jobs[string][LANES];
  longint busy_cycles[string];
  longint lane_cycles[string];
  longint job_cycles[string];
  int most_lanes[string];
  longint suite_jobs[2][LANES];
  longint suite_held_cycles[2];
  longint suite_done[2];
  bit [LANES-1:0] seen_job;
  bit [LANES-1:0] last_chacha;

  logic [LANES-1:0] start;
  logic [LANES-1:0] finish;
  lane_job_t started_job[LANES];
  tag_t finished_tag[LANES];

  // Tap the job and result handshakes of every lane
  for (genvar l = 0; l < LANES; l++) begin : g_tap
    assign start[l] = tb_top.dut.lane_job[l].valid && tb_top.dut.lane_job[l].ready;
    assign started_job[l] = tb_top.dut.lane_job[l].job;
    assign finish[l] = tb_top.dut.lane_done[l].done_valid && tb_top.dut.lane_done[l].done_ready;
    assign finished_tag[l] = tb_top.dut.lane_done[l].done.tag;
  end

  function automatic string sa_name(dir_e dir, spi_t spi);
    return tb_top_pkg::lane_sa_name(int'(dir), longint'(spi));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      held.delete();
      tb_top_pkg::lanes_holding.delete();
      seen_job <= '0;
    end else begin
      bit [LANES-1:0] lanes_of[string];

      // Count the jobs and lanes of each SA in this cycle
      lanes_of.delete();
      foreach (held[tag]) begin
        string name;
        name = sa_name(held[tag].dir, held[tag].spi);
        lanes_of[name][held[tag].lane] = 1'b1;
        job_cycles[name] = (job_cycles.exists(name) ? job_cycles[name] : 0) + 1;
      end
      tb_top_pkg::lanes_holding.delete();
      foreach (lanes_of[name]) begin
        int count;
        count = $countones(lanes_of[name]);
        tb_top_pkg::lanes_holding[name] = count;
        busy_cycles[name] = (busy_cycles.exists(name) ? busy_cycles[name] : 0) + 1;
        lane_cycles[name] = (lane_cycles.exists(name) ? lane_cycles[name] : 0) + count;
        if (!most_lanes.exists(name) || count > most_lanes[name]) most_lanes[name] = count;
      end

      // Drop finished jobs, then add the jobs the lanes take
      for (int l = 0; l < LANES; l++) begin
        if (finish[l] && held.exists(int'(finished_tag[l]))) begin
          job_t done_job;
          done_job = held[int'(finished_tag[l])];
          suite_held_cycles[done_job.chacha] += tb_top_pkg::cycle - done_job.start_cycle;
          suite_done[done_job.chacha]++;
        end
        if (finish[l]) held.delete(int'(finished_tag[l]));
      end
      for (int l = 0; l < LANES; l++) begin
        if (start[l]) begin
          string name;
          name = sa_name(started_job[l].dir, started_job[l].spi);
          held[int'(started_job[l].tag)] = '{
              lane: l,
              dir: started_job[l].dir,
              spi: started_job[l].spi,
              chacha: started_job[l].chacha,
              start_cycle: tb_top_pkg::cycle
          };
          if (!jobs.exists(name)) for (int k = 0; k < LANES; k++) jobs[name][k] = 0;
          jobs[name][l]++;

          // Note each change of suite in the lane
          if (seen_job[l])
            tb_top_cover_pkg::coverage.sample_lane_suite(last_chacha[l], started_job[l].chacha);
          seen_job[l] <= 1'b1;
          last_chacha[l] <= started_job[l].chacha;
          suite_jobs[started_job[l].chacha][l]++;
        end
      end
    end
  end

  // Report the lane use of each SA and suite at the end
  final begin
    for (int chacha = 0; chacha < 2; chacha++) begin
      string per_lane;
      longint total;
      real held_average;
      per_lane = "";
      total = 0;
      for (int l = 0; l < LANES; l++) begin
        per_lane = {per_lane, $sformatf(" %0d", suite_jobs[chacha][l])};
        total += suite_jobs[chacha][l];
      end
      held_average = suite_done[chacha] > 0 ?
          real'(suite_held_cycles[chacha]) / real'(suite_done[chacha]) : 0.0;
      if (total > 0)
        $display("lane use %s: %0d jobs, %0.1f cycles from job to result, jobs per lane%s",
                 chacha ? "ChaCha20-Poly1305" : "AES", total, held_average, per_lane);
    end
    foreach (busy_cycles[name]) begin
      string per_lane;
      per_lane = "";
      for (int l = 0; l < LANES; l++) per_lane = {per_lane, $sformatf(" %0d", jobs[name][l])};
      $display(
          "lane use %s: %0.2f jobs on %0.2f lanes while busy, at most %0d lanes, jobs per lane%s",
          name, real'(job_cycles[name]) / real'(busy_cycles[name]),
          real'(lane_cycles[name]) / real'(busy_cycles[name]), most_lanes[name], per_lane);
    end
  end

endmodule

bind tb_top tb_top_lanes u_lanes (
    .clk  (clk),
    .rst_n(rst_n)
);
