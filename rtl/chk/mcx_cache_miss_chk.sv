// Context cache miss path checker
module mcx_cache_miss_chk
  import mcx_pkg::*;
  import mcx_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookups and retries taken by the read stage, and their decisions
    input logic lookup_take,
    input logic retry_take,
    input logic d_done,
    input logic d_lookup,
    input logic d_retry,
    input logic out_push,
    input logic wb_short,
    input logic mshr_short,
    input logic wb_push,
    input logic wb_room_miss,

    // Retry picks
    input logic                  retry_pick_valid,
    input tenant_t               retry_pick,
    input logic    [TENANTS-1:0] retry_candidates,

    // Write-back queue
    input logic                wb_push_valid,
    input sa_t                 wb_push_sa,
    input logic [WB_DEPTH-1:0] wb_inflight,
    input sa_t  [WB_DEPTH-1:0] wb_sa,
    input logic                wb_answer,
    input logic [      WB_W:0] wb_count,
    input logic [      WB_W:0] wb_answered,
    input logic [      WB_W:0] wb_command_count,
    input logic                wb_error_valid,
    input logic                wb_error_ready,

    // Fill reads issued
    input logic read_issue,
    input sa_t  read_sa,

    // Unlock of a line left without a usable record
    input logic unlock_unusable,
    input logic unlock_dirty,
    input logic unlock_unpinned,

    // Fill error event register
    input logic fill_event,
    input logic fill_event_free,

    // Overflow lines: claims by lookups, the lines in use, the caps and the read-stage answer
    input logic                cfg_valid,
    input tenant_t             cfg_tenant,
    input logic    [ MSHR_W:0] cfg_mshr_cap,
    input tenant_t             d_tenant,
    input logic                overflow_claim,
    input mshr_t               overflow_line,
    input logic    [MSHRS-1:0] overflow_busy,
    input logic                overflow_ok
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic [1:0] in_stages;
  logic [TENANTS-1:0][TENANT_W:0] passed_over;
  logic [TENANTS-1:0] starved;
  logic push_same_sa;
  logic read_behind_write;

  // Overflow lines held per tenant, counted from claims and from lines going free
  logic [MSHR_W:0] cap[TENANTS];
  logic [MSHR_W:0] held[TENANTS];
  logic [MSHRS-1:0] counted;
  tenant_t owner[MSHRS];
  logic [MSHRS-1:0] busy_q;
  logic [2:0] cfg_recent;
  logic held_under_cap;

  // Lookups between the input and their decision: at most one per stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_stages <= '0;
    end else begin
      in_stages <= in_stages + 2'(lookup_take || retry_take) - 2'(d_done && d_lookup);
    end
  end

  // Picks that went to other tenants while a tenant stayed a candidate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed_over <= '0;
    end else begin
      for (int t = 0; t < TENANTS; t++) begin
        if (!retry_candidates[t] || (retry_pick_valid && retry_pick == tenant_t'(t))) begin
          passed_over[t] <= '0;
        end else if (retry_pick_valid) begin
          passed_over[t] <= passed_over[t] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < TENANTS; t++) begin
      starved[t] = passed_over[t] >= (TENANT_W + 1)'(TENANTS);
    end
  end

  always_comb begin
    push_same_sa = 1'b0;
    read_behind_write = 1'b0;
    for (int e = 0; e < WB_DEPTH; e++) begin
      if (wb_inflight[e] && wb_sa[e] == wb_push_sa) begin
        push_same_sa = 1'b1;
      end
      if (wb_inflight[e] && wb_sa[e] == read_sa) begin
        read_behind_write = 1'b1;
      end
    end
  end

  // Track caps, claims and frees
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TENANTS; t++) begin
        cap[t]  <= '0;
        held[t] <= '0;
      end
      counted <= '0;
      busy_q <= '0;
      cfg_recent <= '0;
    end else begin
      busy_q <= overflow_busy;
      cfg_recent <= {cfg_recent[1:0], cfg_valid};
      if (cfg_valid) begin
        cap[cfg_tenant] <= cfg_mshr_cap;
      end
      for (int m = 0; m < MSHRS; m++) begin
        if (busy_q[m] && !overflow_busy[m] && counted[m]) begin
          counted[m] <= 1'b0;
          held[owner[m]] <= held[owner[m]] - 1'b1;
        end
      end
      if (d_done && overflow_claim) begin
        counted[overflow_line] <= 1'b1;
        owner[overflow_line] <= d_tenant;
        held[d_tenant] <= held[d_tenant] + 1'b1;
      end
    end
  end

  assign held_under_cap = held[d_tenant] < cap[d_tenant];

  a_lookup_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      in_stages <= 2'd2 && !(d_done && d_lookup && in_stages == '0))
  else $error("lookup lost or decided twice between the input and the decision stage");

  a_lookup_pushes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) d_done && d_lookup |-> out_push)
  else $error("lookup decision left no item for the scheduler");

  a_retry_not_parked_for_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      d_done && d_lookup && d_retry |-> !wb_short && !mshr_short)
  else $error("retry parked again for want of a write-back entry or an MSHR");

  a_new_miss_leaves_reserve :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      wb_push && d_lookup && !d_retry |-> wb_room_miss)
  else $error("new miss took a write-back entry kept for retries");

  // A tenant with parked packets that stays eligible waits for at most one retry pick of each
  // other tenant
  a_retry_pick_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) starved == '0)
  else $error("eligible tenant passed over by more retry picks than there are other tenants");

  a_one_write_back_per_sa :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wb_push_valid |-> !push_same_sa)
  else $error("second write-back of an SA queued while the first is in flight");

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_issue |-> !read_behind_write)
  else $error("fill read issued while a write-back of its SA is in flight");

  a_answer_for_sent_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wb_answer |-> wb_answered < wb_count)
  else $error("write response with no write-back waiting for one");

  a_command_write_backs_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      wb_command_count <= (WB_W + 1)'(WB_COMMAND_MAX))
  else $error("more flush or drain write-backs in flight than allowed");

  a_error_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rst_n && wb_error_valid && !wb_error_ready |=> wb_error_valid)
  else $error("write-back error withdrawn before its event was taken");

  a_unlock_frees_clean_line :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      unlock_unusable |-> !unlock_dirty && unlock_unpinned)
  else $error("unlock frees a line without a usable record that is dirty or pinned");

  // Overflow lines are charged to the tenant whose lookup claimed them until they go free, and the
  // read stage answers from that count. A cap changed in the last cycles is not checked.
  a_overflow_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      d_done && d_lookup && !d_retry && cfg_recent == '0 |-> overflow_ok == held_under_cap)
  else $error("overflow cap answer disagrees with the overflow lines the tenant holds");

  a_overflow_claim_under_cap :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      d_done && overflow_claim && cfg_recent == '0 |-> held_under_cap)
  else $error("tenant claimed an overflow line at its MSHR cap");

  a_fill_event_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fill_event |-> fill_event_free)
  else $error("fill error event while the previous one is still held");

endmodule
