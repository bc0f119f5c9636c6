// First-beat latency probe

module tb_top_latency_probe;
  import mcx_pkg::*;

  localparam int unsigned STAGES = 27;
  localparam int unsigned LastStage = STAGES - 1;
  localparam int unsigned NetEgressPort = LANES;

  string stage_name[STAGES] = '{
      "first input beat accepted",
      "last input beat accepted",
      "last beat leaves the parser",
      "last cell written",
      "frame chained",
      "parse result ready",
      "stored descriptor accepted",
      "classified descriptor accepted",
      "lookup descriptor accepted",
      "enqueued after the cache hit",
      "context read request",
      "context read response",
      "lane job accepted",
      "job taken by the framer",
      "job taken by the core",
      "first cell request",
      "first cell request acknowledged",
      "first cell response",
      "first block from the reader",
      "first block offered to the core",
      "first block taken by the core",
      "first block out of the core",
      "first cell written by the lane",
      "network release accepted",
      "first egress cell request",
      "first egress cell response",
      "first output beat"
  };

  logic clk;
  logic [LANES-1:0] lane_job_taken;
  logic [LANES-1:0] frame_job_taken;
  logic [LANES-1:0] core_job_taken;
  logic [LANES-1:0] lane_requested;
  logic [LANES-1:0] lane_acked;
  logic [LANES-1:0] lane_answered;
  logic [LANES-1:0] reader_block;
  logic [LANES-1:0] core_offered;
  logic [LANES-1:0] core_in;
  logic [LANES-1:0] core_out;
  logic [LANES-1:0] lane_written;
  logic [STAGES-1:0] fired;
  longint start_cycle;
  longint stage_cycle[STAGES];
  bit enabled;
  bit armed;

  assign clk = tb_top.clk;

  // Gather the lane events
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign lane_job_taken[l] = tb_top.dut.lane_job[l].valid && tb_top.dut.lane_job[l].ready;
    assign frame_job_taken[l] = tb_top.dut.g_lane[l].u_lane.held_issue;
    assign core_job_taken[l] = tb_top.dut.g_lane[l].u_lane.core_job_valid
        && tb_top.dut.g_lane[l].u_lane.core_job_ready;
    assign lane_requested[l] = tb_top.dut.cell_rd[l].req_valid != '0;
    assign lane_acked[l] = tb_top.dut.cell_rd[l].req_ack != '0;
    assign lane_answered[l] = tb_top.dut.cell_rd[l].resp_valid;
    assign reader_block[l] = tb_top.dut.g_lane[l].u_lane.u_frame.u_reader.block_valid;
    assign core_offered[l] = tb_top.dut.g_lane[l].u_lane.core_in_valid;
    assign core_in[l] = tb_top.dut.g_lane[l].u_lane.core_in_valid
        && tb_top.dut.g_lane[l].u_lane.core_in_ready;
    assign core_out[l] = tb_top.dut.g_lane[l].u_lane.core_out_valid
        && tb_top.dut.g_lane[l].u_lane.core_out_ready;
    assign lane_written[l] = tb_top.dut.lane_wr[l].valid && tb_top.dut.lane_wr[l].ready;
  end

  // Take the stage events of this cycle
  function automatic logic [STAGES-1:0] stage_events();
    logic [STAGES-1:0] events;
    events[0] = tb_top.dut.host_in_tvalid && tb_top.dut.host_in_tready && !armed;
    events[1] = tb_top.dut.host_in_tvalid && tb_top.dut.host_in_tready && tb_top.dut.host_in_tlast;
    events[2] = tb_top.dut.parsed_beat[DIR_OUT].tvalid && tb_top.dut.parsed_beat[DIR_OUT].tready
        && tb_top.dut.parsed_beat[DIR_OUT].tlast;
    events[3] = tb_top.dut.u_buf.g_writer[DIR_OUT].u_writer.frame_written;
    events[4] = tb_top.dut.u_buf.g_writer[DIR_OUT].u_writer.frame_valid;
    events[5] = tb_top.dut.parse[DIR_OUT].valid;
    events[6] = tb_top.dut.stored[DIR_OUT].valid && tb_top.dut.stored[DIR_OUT].ready;
    events[7] = tb_top.dut.classified[DIR_OUT].valid && tb_top.dut.classified[DIR_OUT].ready;
    events[8] = tb_top.dut.lookup_desc.valid && tb_top.dut.lookup_desc.ready;
    events[9] = tb_top.dut.enq.valid && tb_top.dut.enq.ready;
    events[10] = tb_top.dut.ctx_rd.req_valid;
    events[11] = tb_top.dut.ctx_rd.resp_valid;
    events[12] = lane_job_taken != '0;
    events[13] = frame_job_taken != '0;
    events[14] = core_job_taken != '0;
    events[15] = lane_requested != '0;
    events[16] = lane_acked != '0;
    events[17] = lane_answered != '0;
    events[18] = reader_block != '0;
    events[19] = core_offered != '0;
    events[20] = core_in != '0;
    events[21] = core_out != '0;
    events[22] = lane_written != '0;
    events[23] = tb_top.dut.net_release.valid && tb_top.dut.net_release.ready;
    events[24] = tb_top.dut.cell_rd[NetEgressPort].req_valid != '0;
    events[25] = tb_top.dut.cell_rd[NetEgressPort].resp_valid;
    events[26] = tb_top.dut.net_out_tvalid && tb_top.dut.net_out_tready;
    return events;
  endfunction

  initial begin
    string test_name;
    enabled = $value$plusargs("test=%s", test_name) && test_name == "latency_1500";
    armed   = 1'b0;
    fired   = '0;
  end

  // Record the first cycle of each stage after the first beat of a frame
  always @(posedge clk) begin
    logic [STAGES-1:0] events;
    if (enabled && tb_top.rst_n) begin
      events = stage_events();
      if (events[0]) begin
        armed <= 1'b1;
        fired = '0;
        start_cycle = tb_top_pkg::cycle;
      end
      if (armed || events[0]) begin
        for (int s = 0; s < STAGES; s++) begin
          if (events[s] && !fired[s]) begin
            fired[s] = 1'b1;
            stage_cycle[s] = tb_top_pkg::cycle;
          end
        end
      end
      if (armed && events[LastStage]) begin
        report();
        armed <= 1'b0;
      end
    end
  end

  // Print the cycle of each stage from the first input beat
  task automatic report();
    $display("latency probe: cycles from the first input beat of frame started at cycle %0d",
             start_cycle);
    for (int s = 0; s < STAGES; s++) begin
      if (fired[s]) begin
        $display("latency probe: %0d %s", stage_cycle[s] - start_cycle, stage_name[s]);
      end else begin
        $display("latency probe: - %s (not seen)", stage_name[s]);
      end
    end
  endtask

endmodule

bind tb_top tb_top_latency_probe u_latency_probe ();
