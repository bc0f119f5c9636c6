// Sequence lease writer

module mcx_seq_lease
  import mcx_pkg::*;
  import mcx_seq_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                [ AXI_ADDR_W-1:0] ctx_base,
    input  logic                                  push_valid,
    input  lease_write_t                          push_write,
    output logic                                  room,
    output logic                                  fill_room,
    // Slots of the writes without a response, oldest at open_first
    output logic                [LEASE_DEPTH-1:0] open_valid,
    output slot_t                                 open_slot   [LEASE_DEPTH],
    // Response to the last open write of a slot, and any error response, one cycle after it
    // arrives
    output logic                                  answer_last,
    output logic                                  error_valid,
    output lease_owner_t                          error_owner,
    // Errors waiting to be reported
    output logic                                  report_valid,
    input  logic                                  report_ready,
    output lease_owner_t                          report_owner,
           mcx_mem_wr_if.client                   mem
);

  typedef enum logic [1:0] {
    WRITE_IDLE,
    WRITE_ADDR,
    WRITE_DATA
  } write_state_e;

  // One whole beat, with the strobes of the lease bytes
  localparam int unsigned BeatOffset = CTX_OFF_SEQ_LEASE - CTX_OFF_SEQ_LEASE % AXI_STRB_W;
  localparam int unsigned LaneShift = 8 * (CTX_OFF_SEQ_LEASE % AXI_STRB_W);

  write_state_e state;
  lease_write_t head;
  logic head_valid;
  logic pop;
  logic [AXI_ADDR_W-1:0] addr_q;
  seq_t value_q;
  lease_owner_t owner_q;
  logic sent_valid;
  lease_owner_t sent_owner;
  logic done;
  logic [LEASE_COUNT_W-1:0] in_flight;
  logic [LEASE_W-1:0] open_next;
  logic [LEASE_W-1:0] open_first;
  logic done_shared;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_ready;
  logic sent_ready;
  logic [LEASE_COUNT_W-1:0] queue_count;
  logic [LEASE_COUNT_W-1:0] sent_count;
  logic report_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LEASE_COUNT_W-1:0] report_count;

  // Writes waiting for the port
  mcx_fifo #(
      .WIDTH($bits(lease_write_t)),
      .DEPTH(LEASE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push_valid),
      .in_ready(queue_ready),
      .in_data(push_write),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data(head),
      .count(queue_count)
  );

  // Writes sent and waiting for their response, answered in order
  mcx_fifo #(
      .WIDTH($bits(lease_owner_t)),
      .DEPTH(LEASE_DEPTH)
  ) u_sent (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mem.req_valid && mem.req_ready),
      .in_ready(sent_ready),
      .in_data(owner_q),
      .out_valid(sent_valid),
      .out_ready(done),
      .out_data(sent_owner),
      .count(sent_count)
  );

  // Leave one place for the push decided in the cycle before. A write in flight also keeps a
  // place for its error report, so a report is never lost.
  assign room = int'(in_flight) + int'(error_valid) + int'(report_count) + 2 <= LEASE_DEPTH;
  assign fill_room = int'(in_flight) + int'(error_valid) + int'(report_count) + 2 +
      RENEWAL_RESERVE <= LEASE_DEPTH;
  assign done = mem.done_valid && sent_valid;

  // Register the response so the slot state and the expiry leave from flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_last <= 1'b0;
      error_valid <= 1'b0;
    end else begin
      answer_last <= done && !done_shared;
      error_valid <= done && mem.done_error;
    end
  end

  always_ff @(posedge clk) begin
    if (done) begin
      error_owner <= sent_owner;
    end
  end

  // Errors wait here for the event writer
  mcx_fifo #(
      .WIDTH($bits(lease_owner_t)),
      .DEPTH(LEASE_DEPTH)
  ) u_reports (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(error_valid),
      .in_ready(report_in_ready),
      .in_data(error_owner),
      .out_valid(report_valid),
      .out_ready(report_ready),
      .out_data(report_owner),
      .count(report_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + LEASE_COUNT_W'(push_valid) - LEASE_COUNT_W'(done);
    end
  end

  // Open writes in push order. One slot can have several, for example the lease of a fill of a
  // record not yet added and the lease of the SA_ADD that follows, so a slot stays pending until
  // its last one is answered. Responses come in push order.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid <= '0;
      open_next  <= '0;
      open_first <= '0;
    end else begin
      if (done) begin
        open_valid[open_first] <= 1'b0;
        open_first <= open_first + 1'b1;
      end
      if (push_valid) begin
        open_valid[open_next] <= 1'b1;
        open_next <= open_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) begin
      open_slot[open_next] <= push_write.owner.slot;
    end
  end

  // Find another open write of the answered slot, or one pushed in the same cycle
  always_comb begin
    done_shared = push_valid && push_write.owner.slot == sent_owner.slot;
    for (int e = 0; e < LEASE_DEPTH; e++) begin
      if (open_valid[e] && LEASE_W'(e) != open_first && open_slot[e] == sent_owner.slot) begin
        done_shared = 1'b1;
      end
    end
  end

  // Address, then one beat
  assign pop = state == WRITE_IDLE && head_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WRITE_IDLE;
    end else begin
      case (state)
        WRITE_IDLE: begin
          if (head_valid) begin
            state <= WRITE_ADDR;
          end
        end
        WRITE_ADDR: begin
          if (mem.req_ready) begin
            state <= WRITE_DATA;
          end
        end
        WRITE_DATA: begin
          if (mem.data_ready) begin
            state <= WRITE_IDLE;
          end
        end
        default: state <= WRITE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      addr_q <= ctx_base + (AXI_ADDR_W'(head.owner.sa) << $clog2(
          CTX_RECORD_BYTES
      )) + AXI_ADDR_W'(BeatOffset);
      value_q <= head.value;
      owner_q <= head.owner;
    end
  end

  assign mem.req_valid = rst_n && state == WRITE_ADDR;
  assign mem.req_addr = addr_q;
  assign mem.req_beats = AXI_LEN_W'(1);
  assign mem.data_valid = rst_n && state == WRITE_DATA;
  assign mem.data = AXI_DATA_W'(value_q) << LaneShift;
  assign mem.data_strb = AXI_STRB_W'(8'hff) << (CTX_OFF_SEQ_LEASE % AXI_STRB_W);
  assign mem.data_last = 1'b1;

endmodule
