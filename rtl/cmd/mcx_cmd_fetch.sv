// Command ring fetch

module mcx_cmd_fetch
  import mcx_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    localparam int unsigned RingIndexWidth = 17,
    localparam int unsigned RecordWidth = 8 * CMD_RECORD_BYTES
) (
    input logic clk,
    input logic rst_n,

    // Ring settings and doorbell
    input  logic                      enable,
    input  logic [    AXI_ADDR_W-1:0] ring_base,
    input  logic [               4:0] ring_size_log2,
    input  logic [RingIndexWidth-1:0] producer,
    output logic [RingIndexWidth-1:0] consumer,
    output logic                      busy,

    // Host memory
    mcx_mem_rd_if.client mem,

    // Commands in ring order
    output logic                   record_valid,
    input  logic                   record_ready,
    output logic [RecordWidth-1:0] record,
    output logic                   record_error
);

  localparam int unsigned SlotWidth = $clog2(DEPTH);
  localparam int unsigned Beats = CMD_RECORD_BYTES / BEAT_BYTES;
  localparam int unsigned BeatWidth = $clog2(Beats + 1);
  localparam int unsigned RecordShift = $clog2(CMD_RECORD_BYTES);

  typedef logic [RingIndexWidth-1:0] index_t;

  index_t issue;
  index_t issue_next;
  index_t wrap_mask;
  index_t slot_mask;
  index_t in_flight;
  logic address_fresh;
  logic [AXI_ADDR_W-1:0] address;
  logic [DEPTH-1:0][Beats-1:0][AXI_DATA_W-1:0] slot_data;
  logic [DEPTH-1:0][BeatWidth-1:0] slot_beats;
  logic [DEPTH-1:0] slot_error;
  logic [SlotWidth-1:0] head;
  logic [SlotWidth-1:0] beat_slot;
  logic issue_take;
  logic deliver;

  // Indices count modulo twice the ring size
  assign slot_mask  = index_t'((RingIndexWidth + 1)'(1) << ring_size_log2) - 1'b1;
  assign wrap_mask  = index_t'((RingIndexWidth + 1)'(2) << ring_size_log2) - 1'b1;
  assign issue_next = (issue + 1'b1) & wrap_mask;
  assign in_flight  = (issue - consumer) & wrap_mask;

  // Record address, one cycle behind the issue index
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address_fresh <= 1'b0;
    end else begin
      address_fresh <= !issue_take;
    end
  end

  always_ff @(posedge clk) begin
    address <= ring_base + (AXI_ADDR_W'(issue & slot_mask) << RecordShift);
  end

  // Read requests, one record each, tagged with their slot
  assign mem.req_valid = rst_n && enable && issue != producer && address_fresh &&
      in_flight < index_t'(DEPTH);
  assign mem.req_addr = address;
  assign mem.req_beats = AXI_LEN_W'(Beats);
  assign mem.req_id = MSHR_W'(issue[SlotWidth-1:0]);
  assign mem.resp_ready = 1'b1;
  assign issue_take = mem.req_valid && mem.req_ready;
  assign beat_slot = mem.resp_id[SlotWidth-1:0];

  // Head of the ring leaves once both of its beats are in
  assign head = consumer[SlotWidth-1:0];
  assign record_valid = consumer != issue && slot_beats[head] == BeatWidth'(Beats);
  assign record = slot_data[head];
  assign record_error = slot_error[head];
  assign deliver = record_valid && record_ready;
  assign busy = consumer != producer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue <= '0;
      consumer <= '0;
      slot_beats <= '0;
      slot_error <= '0;
    end else begin
      if (issue_take) begin
        issue <= issue_next;
      end
      if (deliver) begin
        consumer <= (consumer + 1'b1) & wrap_mask;
        slot_beats[head] <= '0;
        slot_error[head] <= 1'b0;
      end
      if (mem.resp_valid) begin
        slot_beats[beat_slot] <= slot_beats[beat_slot] + 1'b1;
        if (mem.resp_error) begin
          slot_error[beat_slot] <= 1'b1;
        end
      end
    end
  end

  // Beats of different slots may interleave
  always_ff @(posedge clk) begin
    if (mem.resp_valid) begin
      slot_data[beat_slot][slot_beats[beat_slot][BeatWidth-2:0]] <= mem.resp_data;
    end
  end

endmodule
