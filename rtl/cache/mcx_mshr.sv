// Miss status registers and context fill
module mcx_mshr
  import mcx_pkg::*;
  import mcx_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [AXI_ADDR_W-1:0] ctx_base,
    input logic [          31:0] ctx_epoch,

    // Search by SA for the leader, by SA, tenant and direction for the item's own list
    input  sa_t              search_sa,
    input  tenant_t          search_tenant,
    input  dir_e             search_dir,
    output logic             search_hit,
    output mshr_t            search_index,
    output logic             own_hit,
    output mshr_t            own_index,
    output logic             other_dir_hit,
    output mshr_t            other_dir_index,
    output logic [MSHRS-1:0] follow_mask,

    // Free registers, and free ones whose overflow line is free too
    input  logic  [MSHRS-1:0] overflow_busy,
    output logic              free_found,
    output mshr_t             free_index,
    output logic  [ MSHR_W:0] free_count,
    output mshr_t             free_overflow_index,
    output logic  [ MSHR_W:0] free_overflow_count,

    // Updates from the decision stage
    input logic    alloc,
    input mshr_t   alloc_index,
    input sa_t     alloc_sa,
    input tenant_t alloc_tenant,
    input dir_e    alloc_dir,
    input slot_t   alloc_slot,
    input logic    alloc_command,
    input logic    alloc_locked,
    input logic    alloc_counted,
    input logic    alloc_follower,
    input mshr_t   alloc_leader,
    input logic    merge,
    input mshr_t   merge_index,
    input logic    lock_join,
    input mshr_t   lock_join_index,
    input logic    to_lock,
    input mshr_t   to_lock_index,
    input logic    release_entry,
    input mshr_t   release_index,

    // End of a leader with followers, and the follow and end items of the read stage
    input logic             end_start,
    input mshr_t            end_index,
    input logic [MSHRS-1:0] end_mark,
    input logic             end_again,
    input logic             follow_take,
    input mshr_t            follow_take_index,
    input logic             end_take,
    input mshr_t            end_take_index,
    output logic [MSHRS-1:0] follow_marked,
    output logic [MSHRS-1:0] end_ready,

    // Register contents
    output sa_t     [MSHRS-1:0]                   entry_sa,
    output tenant_t [MSHRS-1:0]                   entry_tenant,
    output dir_e    [MSHRS-1:0]                   entry_dir,
    output slot_t   [MSHRS-1:0]                   entry_slot,
    output logic    [MSHRS-1:0]                   entry_command,
    output logic    [MSHRS-1:0]                   entry_counted,
    output logic    [MSHRS-1:0][LIST_COUNT_W-1:0] entry_count,
    output logic    [MSHRS-1:0]                   entry_valid,
    output logic    [MSHRS-1:0]                   entry_follower,
    output logic    [MSHRS-1:0]                   entry_ending,
    output mshr_t   [MSHRS-1:0]                   entry_leader,

    // Write-backs still in flight hold the fill of their SA
    input logic  [WB_DEPTH-1:0] wb_inflight,
    input sa_t   [WB_DEPTH-1:0] wb_sa,
    input logic                 wb_free,
    input logic  [    WB_W-1:0] wb_free_index,
    input logic                 wb_free_error,
    input logic  [WB_DEPTH-1:0] wb_uncaptured,
    input slot_t [WB_DEPTH-1:0] wb_slot,

    // Crypto array write
    output logic        array_valid,
    input  logic        array_ready,
    output slot_t       array_slot,
    output crypto_ctx_t array_data,

    // Per-slot fields
    output logic         fields_valid,
    input  logic         fields_done,
    output slot_t        fields_slot,
    output sa_t          fields_sa,
    output dir_e         fields_dir,
    output logic         fields_usable,
    output slot_fields_t fields_data,

    // Fill completion toward the decision stage
    output logic        done_valid,
    input  logic        done_ready,
    output mshr_t       done_index,
    output logic        done_rec_valid,
    output tenant_t     done_tenant,
    output dir_e        done_dir,
    output crypto_ctx_t done_ctx,
    output logic        done_error,
    output logic        done_stale,

    mcx_mem_rd_if.client mem
);

  typedef enum logic [1:0] {
    FILL_VICTIM,
    FILL_ARRAY,
    FILL_FIELDS,
    FILL_DONE
  } fill_state_e;

  fill_state_e state;

  logic [MSHRS-1:0] valid;
  logic [MSHRS-1:0] locked;
  logic [MSHRS-1:0] follower;
  logic [MSHRS-1:0] ending;
  logic [MSHRS-1:0] end_issued;
  logic [MSHRS-1:0] has_follower;
  logic [MSHRS-1:0] read_sent;
  logic [MSHRS-1:0] read_ready;
  logic [MSHRS-1:0] free_overflow;
  logic [MSHRS-1:0] wb_wait;
  logic [MSHRS-1:0] stale;
  logic [MSHRS-1:0][WB_W-1:0] wb_wait_index;
  logic alloc_wait;
  logic alloc_stale;
  logic [WB_W-1:0] alloc_wait_index;

  logic request_held;
  mshr_t request_id;
  logic request_found;
  mshr_t request_pick;
  sa_t request_sa;
  logic request_move;
  logic port_valid;
  logic port_take;
  mshr_t port_id;
  logic [AXI_ADDR_W-1:0] port_addr;

  logic record_valid;
  record_t record_q;
  mshr_t fill_id;
  logic fill_error;
  logic victim_pending;
  logic usable;
  tenant_t stored_tenant;
  slot_t fill_slot_q;
  sa_t fill_sa_q;
  tenant_t fill_tenant_q;
  dir_e fill_dir_q;
  logic fill_usable_q;

  assign entry_valid = valid;
  assign entry_follower = follower;
  assign entry_ending = ending;

  // Search by SA. An SA has one leader, and at most one MSHR of each tenant and direction.
  always_comb begin
    search_hit   = 1'b0;
    search_index = '0;
    own_hit = 1'b0;
    own_index = '0;
    other_dir_hit = 1'b0;
    other_dir_index = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      follow_mask[m] = valid[m] && follower[m] && entry_sa[m] == search_sa;
      if (valid[m] && !follower[m] && entry_sa[m] == search_sa) begin
        search_hit   = 1'b1;
        search_index = mshr_t'(m);
      end
      if (valid[m] && entry_sa[m] == search_sa && entry_tenant[m] == search_tenant &&
          entry_dir[m] == search_dir) begin
        own_hit   = 1'b1;
        own_index = mshr_t'(m);
      end
      if (valid[m] && entry_sa[m] == search_sa && entry_tenant[m] == search_tenant &&
          entry_dir[m] != search_dir) begin
        other_dir_hit   = 1'b1;
        other_dir_index = mshr_t'(m);
      end
    end
  end

  // Leaders whose followers have all been released
  always_comb begin
    for (int l = 0; l < MSHRS; l++) begin
      has_follower[l] = 1'b0;
      for (int m = 0; m < MSHRS; m++) begin
        if (valid[m] && follower[m] && entry_leader[m] == mshr_t'(l)) begin
          has_follower[l] = 1'b1;
        end
      end
    end
  end

  // Register the end requests, leaving out the one the read stage takes now
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_ready <= '0;
    end else begin
      for (int l = 0; l < MSHRS; l++) begin
        end_ready[l] <= valid[l] && ending[l] && !end_issued[l] && !has_follower[l] &&
            !(end_take && end_take_index == mshr_t'(l));
      end
    end
  end

  // Free registers
  always_comb begin
    free_found = 1'b0;
    free_count = '0;
    free_index = '0;
    free_overflow_index = '0;
    free_overflow_count = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      free_overflow[m] = !valid[m] && !overflow_busy[m];
      if (!valid[m]) begin
        free_found = 1'b1;
        free_index = mshr_t'(m);
      end
      if (free_overflow[m]) begin
        free_overflow_index = mshr_t'(m);
      end
    end
    for (int m = 0; m < MSHRS; m++) begin
      free_count = free_count + (MSHR_W + 1)'(!valid[m]);
      free_overflow_count = free_overflow_count + (MSHR_W + 1)'(free_overflow[m]);
    end
  end

  // Write-back of the SA being allocated, which its read must wait for. An SA has at most one
  // write-back in flight, because its line is filled again only after the write response.
  always_comb begin
    alloc_wait = 1'b0;
    alloc_wait_index = '0;
    for (int e = WB_DEPTH - 1; e >= 0; e--) begin
      if (wb_inflight[e] && wb_sa[e] == alloc_sa && !(wb_free && wb_free_index == WB_W'(e))) begin
        alloc_wait = 1'b1;
        alloc_wait_index = WB_W'(e);
      end
    end
  end

  // A write-back of the SA that fails as the miss is allocated leaves a stale record behind
  assign alloc_stale = wb_free && wb_free_error && wb_sa[wb_free_index] == alloc_sa;

  // Register updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      locked <= '0;
      follower <= '0;
      ending <= '0;
      end_issued <= '0;
      follow_marked <= '0;
      read_sent <= '0;
      wb_wait <= '0;
      stale <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (wb_free && wb_wait_index[m] == wb_free_index) begin
          wb_wait[m] <= 1'b0;
          if (wb_wait[m] && wb_free_error) begin
            stale[m] <= 1'b1;
          end
        end
      end
      if (merge) begin
        entry_count[merge_index] <= entry_count[merge_index] + 1'b1;
      end
      if (lock_join) begin
        entry_command[lock_join_index] <= 1'b1;
      end
      if (to_lock) begin
        locked[to_lock_index] <= 1'b1;
        entry_count[to_lock_index] <= '0;
        ending[to_lock_index] <= 1'b0;
        end_issued[to_lock_index] <= 1'b0;
      end

      // Mark the followers of an ending leader for release
      if (end_start) begin
        ending[end_index] <= 1'b1;
        entry_command[end_index] <= 1'b0;
        entry_count[end_index] <= '0;
      end
      follow_marked <= (follow_marked | (end_start ? end_mark : '0)) &
          ~(follow_take ? MSHRS'(1) << follow_take_index : '0);
      if (end_take) begin
        end_issued[end_take_index] <= 1'b1;
      end
      if (end_again) begin
        end_issued[end_index] <= 1'b0;
      end
      if (release_entry) begin
        valid[release_index]  <= 1'b0;
        locked[release_index] <= 1'b0;
        follower[release_index] <= 1'b0;
        ending[release_index] <= 1'b0;
        end_issued[release_index] <= 1'b0;
      end
      if (alloc) begin
        valid[alloc_index] <= 1'b1;
        locked[alloc_index] <= alloc_locked;
        read_sent[alloc_index] <= 1'b0;
        wb_wait[alloc_index] <= alloc_wait;
        stale[alloc_index] <= alloc_stale;
        wb_wait_index[alloc_index] <= alloc_wait_index;
        entry_sa[alloc_index] <= alloc_sa;
        entry_tenant[alloc_index] <= alloc_tenant;
        entry_dir[alloc_index] <= alloc_dir;
        entry_slot[alloc_index] <= alloc_slot;
        entry_command[alloc_index] <= alloc_command;
        entry_counted[alloc_index] <= alloc_counted;
        entry_count[alloc_index] <= LIST_COUNT_W'(!alloc_command);
        follower[alloc_index] <= alloc_follower;
        entry_leader[alloc_index] <= alloc_leader;
        ending[alloc_index] <= 1'b0;
        end_issued[alloc_index] <= 1'b0;
      end
      if (port_valid && mem.req_ready) begin
        read_sent[port_id] <= 1'b1;
      end
    end
  end

  // Pick a fill to send, once no write-back of its SA is in flight
  always_comb begin
    request_found = 1'b0;
    request_pick  = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      read_ready[m] = valid[m] && !locked[m] && !follower[m] && !read_sent[m] && !wb_wait[m] &&
          !(request_held && request_id == mshr_t'(m)) && !(port_valid && port_id == mshr_t'(m));
      if (read_ready[m]) begin
        request_found = 1'b1;
        request_pick  = mshr_t'(m);
      end
    end
  end

  // Hold the pick for a cycle, then form its address in the port register
  assign port_take = !port_valid || mem.req_ready;
  assign request_move = !request_held || port_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_held <= 1'b0;
      request_id   <= '0;
      port_valid   <= 1'b0;
    end else begin
      if (request_move) begin
        request_held <= request_found;
        request_id   <= request_pick;
      end
      if (port_take) begin
        port_valid <= request_held;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request_move) begin
      request_sa <= entry_sa[request_pick];
    end
    if (port_take) begin
      port_id   <= request_id;
      port_addr <= ctx_base + (AXI_ADDR_W'(request_sa) << $clog2(CTX_RECORD_BYTES));
    end
  end

  assign mem.req_valid = rst_n && port_valid;
  assign mem.req_id = port_id;
  assign mem.req_addr = port_addr;
  assign mem.req_beats = AXI_LEN_W'(CTX_RECORD_BEATS);

  // Whole records from the fill buffer
  mcx_fill_buffer u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .resp_valid(mem.resp_valid),
      .resp_ready(mem.resp_ready),
      .resp_data(mem.resp_data),
      .resp_last(mem.resp_last),
      .resp_error(mem.resp_error),
      .resp_id(mem.resp_id),
      .record_valid(record_valid),
      .record_ready(done_valid && done_ready),
      .record_id(fill_id),
      .record_error(fill_error),
      .record(record_q)
  );

  // Steps of the oldest complete record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FILL_VICTIM;
    end else if (record_valid) begin
      case (state)
        // A record read with an error is installed nowhere
        FILL_VICTIM: begin
          if (!victim_pending) begin
            state <= fill_error ? FILL_DONE : FILL_ARRAY;
          end
        end
        FILL_ARRAY: begin
          if (array_ready) begin
            state <= FILL_FIELDS;
          end
        end
        FILL_FIELDS: begin
          if (fields_done) begin
            state <= FILL_DONE;
          end
        end
        FILL_DONE: begin
          if (done_ready) begin
            state <= FILL_VICTIM;
          end
        end
        default: state <= FILL_VICTIM;
      endcase
    end
  end

  // Hold the fill until the victim has left its slot
  always_comb begin
    victim_pending = 1'b0;
    for (int e = 0; e < WB_DEPTH; e++) begin
      if (wb_uncaptured[e] && wb_slot[e] == entry_slot[fill_id]) begin
        victim_pending = 1'b1;
      end
    end
  end

  // Judge the record. A packet fill that waited on a failed write-back of its SA read the record
  // the write-back left behind, which a command may still read. A usable record goes in under
  // the tenant it names, whoever missed.
  assign done_stale = stale[fill_id] && !entry_command[fill_id];
  assign usable = record_usable(record_q, ctx_epoch) && !fill_error && !done_stale;
  assign stored_tenant = record_tenant(record_q);
  assign done_rec_valid = usable;
  assign done_tenant = usable ? stored_tenant : entry_tenant[fill_id];
  assign done_ctx = decode_crypto(record_q, usable);
  assign done_dir = done_ctx.cfg.dir;
  assign done_error = fill_error;
  assign done_index = fill_id;
  assign done_valid = record_valid && state == FILL_DONE;

  assign array_valid = record_valid && state == FILL_ARRAY;
  assign array_slot = entry_slot[fill_id];
  assign array_data = done_ctx;

  // Register what goes to the per-slot units, as the steps before give it time to settle. The
  // direction and tenant are the record's own, because the packet or command that missed may
  // name others.
  always_ff @(posedge clk) begin
    fill_slot_q   <= entry_slot[fill_id];
    fill_sa_q     <= entry_sa[fill_id];
    fill_tenant_q <= done_tenant;
    fill_dir_q    <= done_ctx.cfg.dir;
    fill_usable_q <= usable;
  end

  assign fields_valid = record_valid && state == FILL_FIELDS;
  assign fields_slot = fill_slot_q;
  assign fields_sa = fill_sa_q;
  assign fields_dir = fill_dir_q;
  assign fields_usable = fill_usable_q;
  assign fields_data = decode_fields(record_q, fill_tenant_q);

endmodule
