// Commit-time replay check and window update

module mcx_seq_update
  import mcx_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
           mcx_seq_commit_if.server commit,
    // Window array port
    output logic                    read_request,
    output slot_t                   read_slot,
    input  logic                    read_grant,
    input  replay_window_t          rdata,
    output logic                    write_valid,
    output slot_t                   write_slot,
    output replay_window_t          write_data,
    // Slot still in flight here
    input  slot_t                   probe_slot,
    output logic                    probe_hit
);

  localparam int unsigned IndexW = $clog2(WINDOW_MAX);

  // Request waiting for its read
  logic r_valid;
  slot_t r_slot;
  seq_t r_seq;
  logic [SEQ_W:0] r_seq_plus_window;
  logic r_update;

  // Check
  logic k_valid;
  slot_t k_slot;
  seq_t k_seq;
  logic [SEQ_W:0] k_seq_plus_window;
  logic k_update;
  logic k_bit;
  logic k_hit_m;
  logic k_hit_a;
  logic k_replay;

  // Mask
  logic m_valid;
  slot_t m_slot;
  seq_t m_seq;
  logic m_accepted;
  replay_window_t m_base;
  seq_t m_top_before;
  logic [SEQ_W:0] m_gap;
  logic m_advance;
  logic m_clear_all;
  logic [IndexW-1:0] m_first;
  logic [IndexW-1:0] m_last;
  logic [WINDOW_MAX-1:0] m_range;

  // Apply
  logic a_valid;
  slot_t a_slot;
  seq_t a_seq;
  logic a_accepted;
  logic [WINDOW_MAX-1:0] a_bitmap;
  seq_t a_top;
  logic a_advance;
  logic a_clear_all;
  logic [WINDOW_MAX-1:0] a_range;
  logic [WINDOW_MAX-1:0] a_kept;
  replay_window_t a_out;
  logic a_write;

  // Take a request when the read slot is free or leaving
  assign commit.req_ready = rst_n && (!r_valid || read_grant);
  assign read_request = r_valid;
  assign read_slot = r_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      k_valid <= 1'b0;
      m_valid <= 1'b0;
      a_valid <= 1'b0;
    end else begin
      if (commit.req_ready) begin
        r_valid <= commit.req_valid;
      end
      k_valid <= r_valid && read_grant;
      m_valid <= k_valid;
      a_valid <= m_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (commit.req_valid && commit.req_ready) begin
      r_slot <= commit.req_slot;
      r_seq <= commit.req_seq;
      r_seq_plus_window <= {1'b0, commit.req_seq} + (SEQ_W + 1)'(commit.req_window);
      r_update <= commit.req_update;
    end
    if (r_valid && read_grant) begin
      k_slot <= r_slot;
      k_seq <= r_seq;
      k_seq_plus_window <= r_seq_plus_window;
      k_update <= r_update;
    end
  end

  // The read misses the two commits ahead in mask and apply, so check against their numbers too
  assign a_write = a_valid && a_accepted;
  assign k_hit_m = m_valid && m_accepted && m_slot == k_slot;
  assign k_hit_a = a_write && a_slot == k_slot;
  assign k_bit = rdata.bitmap[k_seq[IndexW-1:0]];

  assign k_replay = k_seq == '0 ||
      {1'b0, rdata.top} >= k_seq_plus_window ||
      (k_hit_m && {1'b0, m_seq} >= k_seq_plus_window) ||
      (k_hit_a && {1'b0, a_seq} >= k_seq_plus_window) ||
      (k_hit_m && m_seq == k_seq) ||
      (k_hit_a && a_seq == k_seq) ||
      (k_seq <= rdata.top && k_bit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit.resp_valid <= 1'b0;
    end else begin
      commit.resp_valid <= k_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (k_valid) begin
      commit.resp_replay <= k_replay;
      m_slot <= k_slot;
      m_seq <= k_seq;
      m_accepted <= k_update && !k_replay;
      m_base <= k_hit_a ? a_out : rdata;
    end
  end

  // Clear the numbers passed over, as a circular range of bit positions
  assign m_top_before = a_write && a_slot == m_slot ? a_top : m_base.top;
  assign m_gap = {1'b0, m_seq} - {1'b0, m_top_before};
  assign m_advance = !m_gap[SEQ_W] && m_gap != '0;
  assign m_clear_all = m_gap[SEQ_W-1:IndexW] != '0;
  assign m_first = m_top_before[IndexW-1:0] + 1'b1;
  assign m_last = m_seq[IndexW-1:0];

  always_comb begin
    for (int i = 0; i < WINDOW_MAX; i++) begin
      if (m_first <= m_last) begin
        m_range[i] = IndexW'(i) >= m_first && IndexW'(i) <= m_last;
      end else begin
        m_range[i] = IndexW'(i) >= m_first || IndexW'(i) <= m_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (m_valid) begin
      a_slot <= m_slot;
      a_seq <= m_seq;
      a_accepted <= m_accepted;
      a_bitmap <= a_write && a_slot == m_slot ? a_out.bitmap : m_base.bitmap;
      a_top <= m_advance ? m_seq : m_top_before;
      a_advance <= m_advance;
      a_clear_all <= m_advance && m_clear_all;
      a_range <= m_range;
    end
  end

  // Apply the mask and set the bit
  always_comb begin
    a_kept = a_bitmap;
    if (a_clear_all) begin
      a_kept = '0;
    end else if (a_advance) begin
      a_kept = a_bitmap & ~a_range;
    end
    a_out.top = a_top;
    a_out.bitmap = a_kept;
    a_out.bitmap[a_seq[IndexW-1:0]] = 1'b1;
  end

  assign write_valid = a_write;
  assign write_slot = a_slot;
  assign write_data = a_out;

  assign probe_hit = (r_valid && r_slot == probe_slot) || (k_valid && k_slot == probe_slot) ||
      (m_valid && m_slot == probe_slot) || (a_valid && a_slot == probe_slot);

endmodule
