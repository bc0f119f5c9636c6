// Context cache checker
module mcx_cache_chk
  import mcx_pkg::*;
  import mcx_cache_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             unpin_valid,
    input logic [PIN_W-1:0] unpin_pins,
    input logic             pin_add,
    input logic             pin_same_slot,
    input logic    [MSHRS-1:0] mshr_valid,
    input sa_t     [MSHRS-1:0] mshr_sa,
    input tenant_t [MSHRS-1:0] mshr_tenant,
    input dir_e    [MSHRS-1:0] mshr_dir,
    input logic    [MSHRS-1:0] mshr_follower,
    input mshr_t   [MSHRS-1:0] mshr_leader,
    input logic    [MSHRS-1:0] mshr_ending,

    // Followers allocated beside a leader
    input logic      follow_alloc,
    input mshr_t     follow_alloc_leader,
    input logic      lock_join,
    input mshr_t     lock_join_leader,

    // Packets put on MSHR lists, and lists moved to a queue
    input logic      enq_mshr,
    input mshr_t     enq_index,
    input pkt_desc_t enq_desc,
    input logic      splice,
    input mshr_t     splice_index,
    input tenant_t   splice_tenant,
    input dir_e      splice_dir,

    // Tenant written into a line at a fill, and the tenant its record names
    input logic    fill_tag_usable,
    input tenant_t fill_tag_tenant,
    input tenant_t fill_record_tenant,
    input logic             fill_write,
    input logic             fill_filling,

    // Tag writes and the two places that read the tag RAM
    input logic                       tag_write,
    input slot_t                      tag_slot,
    input line_tag_t                  tag_data,
    input line_tag_t [CACHE_WAYS-1:0] tag_row,
    input logic      [     PIN_W-1:0] tag_slot_pins,
    input logic                       tag_slot_unpin,
    input logic                       snapshot,
    input set_t                       snapshot_set,
    input line_tag_t [CACHE_WAYS-1:0] snapshot_tags,
    input logic                       d_valid,
    input set_t                       d_set,
    input slot_t                      d_slot,
    input line_tag_t                  d_slot_tag,
    input logic                       d_slot_used,
    input logic                       wb_push,
    input logic                       wb_push_ready,
    input logic                       out_push,
    input logic                       out_ready
);

  // Arm the checks at the first reset, because every flop starts at a random value before it
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic two_leaders;
  logic two_lists;
  logic orphan;
  logic [MSHRS-1:0] list_used;
  tenant_t list_tenant[MSHRS];
  dir_e list_dir[MSHRS];
  line_tag_t shadow[SLOTS];
  logic snapshot_ok;
  logic row_ok;
  logic replaced;
  logic slot_tag_ok;

  // One leader per SA, one list per SA, tenant and direction, and a leader behind every follower
  always_comb begin
    two_leaders = 1'b0;
    two_lists = 1'b0;
    orphan = 1'b0;
    for (int a = 0; a < MSHRS; a++) begin
      for (int b = a + 1; b < MSHRS; b++) begin
        if (mshr_valid[a] && mshr_valid[b] && mshr_sa[a] == mshr_sa[b]) begin
          if (!mshr_follower[a] && !mshr_follower[b]) begin
            two_leaders = 1'b1;
          end
          if (mshr_tenant[a] == mshr_tenant[b] && mshr_dir[a] == mshr_dir[b]) begin
            two_lists = 1'b1;
          end
        end
      end
      if (mshr_valid[a] && mshr_follower[a] && !(mshr_valid[mshr_leader[a]] &&
          !mshr_follower[mshr_leader[a]] && mshr_sa[mshr_leader[a]] == mshr_sa[a])) begin
        orphan = 1'b1;
      end
    end
  end

  // Tenant and direction of the packets on each MSHR list, from the enqueues
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_used <= '0;
    end else begin
      if (splice) begin
        list_used[splice_index] <= 1'b0;
      end
      if (enq_mshr) begin
        list_used[enq_index] <= 1'b1;
        list_tenant[enq_index] <= enq_desc.pkt.tenant;
        list_dir[enq_index] <= enq_desc.pkt.dir;
      end
    end
  end

  // Keep every tag in flops, as a reference for the RAM and its bypass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        shadow[s] <= '0;
      end
    end else if (tag_write) begin
      shadow[tag_slot] <= tag_data;
    end
  end

  // Compare a valid way in full, an invalid one by its valid and version bits
  function automatic logic same_tag(input line_tag_t seen, input line_tag_t kept);
    return kept.valid ? seen == kept : !seen.valid && seen.version == kept.version;
  endfunction

  assign slot_tag_ok = same_tag(d_slot_tag, shadow[d_slot]);

  // A write that takes a valid line away from its SA
  assign replaced = shadow[tag_slot].valid &&
      (!tag_data.valid || tag_data.sa != shadow[tag_slot].sa);

  always_comb begin
    snapshot_ok = 1'b1;
    row_ok = 1'b1;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      if (!same_tag(snapshot_tags[w], shadow[{1'b0, snapshot_set, way_t'(w)}])) begin
        snapshot_ok = 1'b0;
      end
      if (way_t'(w) != tag_slot[CACHE_WAY_W-1:0] && !same_tag(
              tag_row[w], shadow[{1'b0, tag_slot[SLOT_W-2:CACHE_WAY_W], way_t'(w)}]
          )) begin
        row_ok = 1'b0;
      end
    end
  end

  a_one_leader_per_sa :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !two_leaders)
  else $error("two leader MSHRs hold one SA");

  a_one_list_per_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !two_lists)
  else $error("two MSHRs hold one SA for one tenant and direction");

  a_follower_has_leader :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !orphan)
  else $error("follower MSHR without a leader of its SA");

  a_no_follower_of_ending_leader :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      follow_alloc |-> !mshr_ending[follow_alloc_leader])
  else $error("follower allocated beside a leader that is ending");

  a_no_lock_joins_ending_leader :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      lock_join |-> !mshr_ending[lock_join_leader])
  else $error("lock joins a leader that is ending");

  a_list_of_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      enq_mshr && list_used[enq_index] |->
      enq_desc.pkt.tenant == list_tenant[enq_index] && enq_desc.pkt.dir == list_dir[enq_index])
  else $error("packet put on an MSHR list of another tenant or direction");

  a_splice_to_own_queue :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      splice && list_used[splice_index] |->
      splice_tenant == list_tenant[splice_index] && splice_dir == list_dir[splice_index])
  else $error("MSHR list moved into the queue of another tenant or direction");

  a_line_names_record_tenant :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_tag_usable |-> fill_tag_tenant == fill_record_tenant)
  else $error("line filled from a usable record names another tenant");

  a_pin_not_below_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      unpin_valid && !(pin_add && pin_same_slot) |-> unpin_pins != '0)
  else $error("unpin of a slot with no pins");

  a_fill_into_filling_line :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fill_write |-> fill_filling)
  else $error("fill completes into a line that is not being filled");

  a_snapshot_is_current :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) snapshot |-> snapshot_ok)
  else $error("set read from the tag RAM differs from the tags written");

  a_row_write_is_current :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tag_write && tag_slot < SLOT_W'(CACHE_LINES) |-> row_ok)
  else $error("tag row write would change ways other than its own");

  a_replace_unpinned_line :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tag_write && replaced |->
      tag_slot_pins == '0 || (tag_slot_pins == PIN_W'(1) && tag_slot_unpin))
  else $error("line replaced while packets still pin it");

  a_slot_tag_is_current :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) d_valid && d_slot_used |-> slot_tag_ok)
  else $error("decision reads a stale tag of its slot");

  a_line_slot_in_item_set :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      d_valid && d_slot < SLOT_W'(CACHE_LINES) |-> d_slot[SLOT_W-2:CACHE_WAY_W] == d_set)
  else $error("decision item reads a line outside its set");

  a_line_write_in_item_set :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tag_write && tag_slot < SLOT_W'(CACHE_LINES) |-> tag_slot[SLOT_W-2:CACHE_WAY_W] == d_set)
  else $error("tag write outside the set of the decision item");

  a_write_back_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wb_push |-> wb_push_ready)
  else $error("write-back pushed into a full queue");

  a_output_has_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) out_push |-> out_ready)
  else $error("scheduler item pushed into a full queue");

endmodule
