// Lease holds
module mcx_sched_hold
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lease writes from the sequencing unit
    input logic  lease_fill_valid,
    input slot_t lease_fill_slot,
    input logic  lease_done_valid,
    input slot_t lease_done_slot,

    // Hold of an appended packet and of a spliced MSHR list, by slot
    input  slot_t append_slot,
    output logic  append_held,
    output hold_t append_hold,
    input  slot_t splice_slot,
    output logic  splice_held,
    output hold_t splice_hold,

    // A list or packet put on a hold list
    input logic    attach_valid,
    input hold_t   attach_hold,
    input tenant_t attach_tenant,

    // Hold lists that hold packets
    input logic [LEASE_HOLDS-1:0] held,

    // Hold list answered, to be spliced into its tenant's outbound queue
    output logic    release_valid,
    output hold_t   release_hold,
    output tenant_t release_tenant,

    output logic [TENANTS-1:0] tenant_held
);

  // Fill holds
  logic [LEASE_HOLDS-1:0] hold_valid;
  logic [LEASE_HOLDS-1:0] hold_done;
  slot_t hold_slot[LEASE_HOLDS];
  tenant_t hold_tenant[LEASE_HOLDS];
  logic [LEASE_HOLDS-1:0] hold_open;
  logic [LEASE_HOLDS-1:0] hold_free;
  logic [LEASE_HOLDS-1:0] hold_pick;
  logic [LEASE_HOLDS-1:0] release_ready;
  logic [LEASE_HOLDS-1:0] release_pick;
  logic fill_open;

  // Pick the lowest free entries and the lowest answered hold list
  assign hold_free = ~hold_valid & ~held;
  assign release_ready = hold_valid & hold_done & held;

  mcx_arb_prio #(
      .N(LEASE_HOLDS)
  ) u_hold_pick (
      .req  (hold_free),
      .grant(hold_pick)
  );

  mcx_arb_prio #(
      .N(LEASE_HOLDS)
  ) u_release_pick (
      .req  (release_ready),
      .grant(release_pick)
  );

  // Look up the open holds by slot. A second fill lease of a slot joins its open hold.
  always_comb begin
    fill_open = 1'b0;
    append_held = 1'b0;
    append_hold = '0;
    splice_held = 1'b0;
    splice_hold = '0;
    release_hold = '0;
    for (int h = 0; h < LEASE_HOLDS; h++) begin
      hold_open[h] = hold_valid[h] && !hold_done[h];
      if (hold_open[h] && hold_slot[h] == lease_fill_slot &&
          !(lease_done_valid && lease_done_slot == lease_fill_slot)) begin
        fill_open = 1'b1;
      end
      if (hold_open[h] && hold_slot[h] == append_slot) begin
        append_held = 1'b1;
        append_hold = hold_t'(h);
      end
      if (hold_open[h] && hold_slot[h] == splice_slot) begin
        splice_held = 1'b1;
        splice_hold = hold_t'(h);
      end
      if (release_pick[h]) begin
        release_hold = hold_t'(h);
      end
    end
  end

  assign release_valid  = release_ready != '0;
  assign release_tenant = hold_tenant[release_hold];

  // Open a hold per fill lease, close it at the response, free it once its list has left
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= '0;
      hold_done  <= '0;
    end else begin
      for (int h = 0; h < LEASE_HOLDS; h++) begin
        if (hold_valid[h] && hold_done[h] && !held[h]) begin
          hold_valid[h] <= 1'b0;
        end
        if (hold_open[h] && lease_done_valid && hold_slot[h] == lease_done_slot) begin
          hold_done[h] <= 1'b1;
        end
        if (lease_fill_valid && !fill_open && hold_pick[h]) begin
          hold_valid[h] <= 1'b1;
          hold_done[h]  <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < LEASE_HOLDS; h++) begin
      if (lease_fill_valid && !fill_open && hold_pick[h]) begin
        hold_slot[h] <= lease_fill_slot;
      end
    end
    if (attach_valid) begin
      hold_tenant[attach_hold] <= attach_tenant;
    end
  end

  // Tell the flush whose packets are held
  always_comb begin
    tenant_held = '0;
    for (int h = 0; h < LEASE_HOLDS; h++) begin
      if (hold_valid[h] && held[h]) begin
        tenant_held[hold_tenant[h]] = 1'b1;
      end
    end
  end

endmodule
