// Lease-end holds
module mcx_sched_park
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Packet leaving the decision stage, and whether it opens a hold or parks
    input logic    decided_valid,
    input page_t   decided_page,
    input slot_t   decided_slot,
    input tenant_t decided_tenant,
    input logic    decided_open,
    input logic    decided_park,
    input logic    decided_pending,

    // Youngest packet that can still be of the SA outside its new hold
    input logic  mark_valid,
    input page_t mark_page,

    // Lease writes answered by the sequencing unit
    input logic  lease_done_valid,
    input slot_t lease_done_slot,

    // Hold of the packet in the decision stage
    input  slot_t decide_slot,
    output logic  decide_held,
    output logic  decide_parking,
    output logic  room,

    // Hold of an appended packet, and of the packet parked in the cycle before
    input  slot_t append_slot,
    output logic  append_held,
    output list_t append_list,
    input  logic  parked_valid,
    input  slot_t parked_slot,
    output list_t parked_list,

    // Hold lists that hold packets, parked list first
    input logic [2*PARK_HOLDS-1:0] held,

    // List of an answered hold, to be spliced into its tenant's outbound queue
    output logic  release_valid,
    output list_t release_source,
    output list_t release_target,
    input  logic  release_taken,

    output logic [TENANTS-1:0] tenant_held
);

  logic [PARK_HOLDS-1:0] hold_valid;
  slot_t hold_slot[PARK_HOLDS];
  tenant_t hold_tenant[PARK_HOLDS];
  logic [PARK_HOLDS-1:0] hold_parking;
  logic [PARK_HOLDS-1:0] hold_answered;
  logic [PARK_HOLDS-1:0] hold_sealed;
  page_t hold_mark[PARK_HOLDS];

  logic [PARK_HOLDS-1:0] hold_merged;
  logic [PARK_HOLDS-1:0] hold_free;
  logic [PARK_HOLDS-1:0] hold_pick;
  logic [PARK_HOLDS-1:0] decided_match;
  logic [PARK_HOLDS-1:0] parked_match;
  logic [PARK_HOLDS-1:0] busy;
  logic [PARK_HOLDS-1:0] closing_busy;
  logic [PARK_HOLDS-1:0] parked_empty;
  logic [PARK_HOLDS-1:0] arrivals_empty;
  logic [PARK_HOLDS-1:0] release_ready;
  logic [PARK_HOLDS-1:0] release_pick;
  logic [PARK_HOLDS-1:0] close_empty;
  park_t release_hold;
  logic release_merge;
  logic open_new;

  // Pick the lowest free hold and the lowest answered one
  for (genvar h = 0; h < PARK_HOLDS; h++) begin : g_state
    assign parked_empty[h] = !held[2*h];
    assign arrivals_empty[h] = !held[2*h+1];
    assign hold_free[h] = !hold_valid[h] && parked_empty[h] && arrivals_empty[h];
  end

  mcx_arb_prio #(
      .N(PARK_HOLDS)
  ) u_hold_pick (
      .req  (hold_free),
      .grant(hold_pick)
  );

  assign room = hold_free != '0;

  // A hold is busy while a parked packet is on its way onto its list. A sealed hold gets no new
  // packet at the decision stage, so only a closing hold needs to see the decision itself, and
  // the release request stays off the decision path.
  always_comb begin
    for (int h = 0; h < PARK_HOLDS; h++) begin
      decided_match[h] = hold_valid[h] && hold_slot[h] == decided_slot;
      parked_match[h] = hold_valid[h] && hold_slot[h] == parked_slot;
      busy[h] = parked_valid && parked_match[h];
      closing_busy[h] = busy[h] || (decided_valid && decided_park && decided_match[h]);
    end
  end

  // An answered hold that holds nothing closes at once, sealed or not, because nothing of its SA
  // waits in it. An arrival in that cycle goes straight to the queue.
  always_comb begin
    for (int h = 0; h < PARK_HOLDS; h++) begin
      close_empty[h] = hold_valid[h] && hold_answered[h] && !closing_busy[h] && parked_empty[h] &&
          arrivals_empty[h];
    end
  end

  // Look up the holds by slot
  always_comb begin
    decide_held = 1'b0;
    decide_parking = 1'b0;
    append_held = 1'b0;
    append_list = '0;
    parked_list = '0;
    for (int h = 0; h < PARK_HOLDS; h++) begin
      if (hold_valid[h] && hold_slot[h] == decide_slot) begin
        decide_held = 1'b1;
        decide_parking = hold_parking[h];
      end
      if (hold_valid[h] && !close_empty[h] && hold_slot[h] == append_slot) begin
        append_held = 1'b1;
        append_list = hold_merged[h] ? park_list(park_t'(h)) : arrival_list(park_t'(h));
      end
      if (parked_match[h]) begin
        parked_list = park_list(park_t'(h));
      end
    end
  end

  assign open_new = decided_valid && decided_open && decided_match == '0 && room;

  // Once answered and sealed, the arrivals are first spliced behind the parked packets, and the
  // whole list then goes to the tenant's outbound queue as the hold closes
  always_comb begin
    for (int h = 0; h < PARK_HOLDS; h++) begin
      release_ready[h] = hold_valid[h] && hold_answered[h] && hold_sealed[h] && !busy[h] &&
          !(parked_empty[h] && arrivals_empty[h]);
    end
  end

  mcx_arb_prio #(
      .N(PARK_HOLDS)
  ) u_release_pick (
      .req  (release_ready),
      .grant(release_pick)
  );

  always_comb begin
    release_hold = '0;
    for (int h = 0; h < PARK_HOLDS; h++) begin
      if (release_pick[h]) begin
        release_hold = park_t'(h);
      end
    end
  end

  assign release_valid = release_ready != '0;
  assign release_merge = !parked_empty[release_hold] && !arrivals_empty[release_hold];
  always_comb begin
    if (release_merge) begin
      release_source = arrival_list(release_hold);
      release_target = park_list(release_hold);
    end else if (parked_empty[release_hold]) begin
      release_source = arrival_list(release_hold);
      release_target = queue_list(hold_tenant[release_hold], DIR_OUT);
    end else begin
      release_source = park_list(release_hold);
      release_target = queue_list(hold_tenant[release_hold], DIR_OUT);
    end
  end

  // Open, park, answer, seal and close
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= '0;
      hold_parking <= '0;
      hold_answered <= '0;
      hold_sealed <= '0;
      hold_merged <= '0;
    end else begin
      for (int h = 0; h < PARK_HOLDS; h++) begin
        if (close_empty[h]) begin
          hold_valid[h] <= 1'b0;
        end
        if (release_taken && release_pick[h]) begin
          if (release_merge) begin
            hold_merged[h] <= 1'b1;
          end else begin
            hold_valid[h] <= 1'b0;
          end
        end
        if (hold_valid[h] && lease_done_valid && hold_slot[h] == lease_done_slot) begin
          hold_answered[h] <= 1'b1;
        end
        if (hold_valid[h] && decided_valid && decided_page == hold_mark[h]) begin
          hold_sealed[h] <= 1'b1;
        end
        if (decided_valid && decided_park && decided_match[h]) begin
          hold_parking[h] <= 1'b1;
        end

        // A decision that saw no renewal in flight gets no answer, so its packets go back at once
        // and meet the lease again at their next read
        if (open_new && hold_pick[h]) begin
          hold_valid[h] <= 1'b1;
          hold_parking[h] <= decided_park;
          hold_answered[h] <= !decided_pending;
          hold_sealed[h] <= !mark_valid;
          hold_merged[h] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < PARK_HOLDS; h++) begin
      if (open_new && hold_pick[h]) begin
        hold_slot[h]   <= decided_slot;
        hold_tenant[h] <= decided_tenant;
        hold_mark[h]   <= mark_page;
      end
    end
  end

  // Tell the flush whose packets are held
  always_comb begin
    tenant_held = '0;
    for (int h = 0; h < PARK_HOLDS; h++) begin
      if (hold_valid[h] && !(parked_empty[h] && arrivals_empty[h])) begin
        tenant_held[hold_tenant[h]] = 1'b1;
      end
    end
  end

endmodule
