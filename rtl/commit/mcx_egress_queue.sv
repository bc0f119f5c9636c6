// Egress release queue

module mcx_egress_queue
  import mcx_pkg::*;
  import mcx_commit_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          running,
    input  logic          in_valid,
    output logic          in_ready,
    input  egress_entry_t in_entry,
    input  logic          written_valid,
    input  tag_t          written_tag,
    output logic          pick_valid,
    output egress_entry_t pick_entry,
    input  logic          pick_take
);

  localparam int unsigned IndexWidth = $clog2(DEPTH);
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  egress_entry_t entries[DEPTH];
  logic [CountWidth-1:0] count;
  logic [DEPTH-1:0] written;
  logic written_found;
  logic [IndexWidth-1:0] written_index;
  logic [IndexWidth-1:0] pick_index;
  logic push;
  egress_entry_t incoming;
  logic pass;

  // An empty queue hands the arriving release straight to the pick
  assign in_ready = running && count != CountWidth'(DEPTH);
  assign pass = count == '0 && pick_take;
  assign push = in_valid && in_ready && !pass;

  // Oldest fully written packet first, else the oldest packet cut-through
  for (genvar i = 0; i < DEPTH; i++) begin : g_written
    assign written[i] = CountWidth'(i) < count && entries[i].fully_written;
  end

  mcx_ffs_from #(
      .N(DEPTH)
  ) u_oldest_written (
      .vector(written),
      .start ('0),
      .found (written_found),
      .index (written_index)
  );

  assign pick_index = written_found ? written_index : '0;
  assign pick_valid = count != '0 || (running && in_valid);
  // A written notice in the cycle of the pick must reach the picked entry, or it is lost
  always_comb begin
    pick_entry = count == '0 ? incoming : entries[pick_index];
    if (written_valid && written_tag == pick_entry.tag) begin
      pick_entry.fully_written = 1'b1;
    end
  end

  // A lane may finish while its release is on the way in
  always_comb begin
    incoming = in_entry;
    if (written_valid && written_tag == in_entry.tag) begin
      incoming.fully_written = 1'b1;
    end
  end

  // Close the gap left by the pick, then append
  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      egress_entry_t entry;
      entry = pick_take && IndexWidth'(i) >= pick_index && i < DEPTH - 1 ? entries[i+1] : entries[i];
      if (written_valid && written_tag == entry.tag) begin
        entry.fully_written = 1'b1;
      end
      if (push && CountWidth'(i) == count - CountWidth'(pick_take && !pass)) begin
        entry = incoming;
      end
      entries[i] <= entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + CountWidth'(push) - CountWidth'(pick_take && !pass);
    end
  end

endmodule
