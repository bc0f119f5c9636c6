// Context cache tags, pin counts and ages
module mcx_cache_tags
  import mcx_pkg::*;
  import mcx_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Set and overflow read
    input  set_t                                  read_set,
    input  sa_t                                   read_sa,
    output line_tag_t [CACHE_WAYS-1:0]            set_tags,
    output logic      [CACHE_WAYS-1:0][PIN_W-1:0] set_pins,
    output logic      [CACHE_WAYS-1:0][LRU_W-1:0] set_ages,
    output logic      [CACHE_WAYS-1:0]            set_cold,
    output logic                                  overflow_hit,
    output mshr_t                                 overflow_index,
    output logic      [     MSHRS-1:0]            overflow_valid,

    // Slot read
    input  slot_t                 read_slot,
    output line_tag_t             slot_tag,
    output logic      [PIN_W-1:0] slot_pins,

    // Line versions for dispatch
    output logic [SLOTS-1:0] versions,

    // Tag write
    input logic      tag_write,
    input slot_t     tag_slot,
    input line_tag_t tag_data,

    // Use of a line
    input logic  touch,
    input slot_t touch_slot,

    // Pin counts
    input logic              pin_add,
    input slot_t             pin_add_slot,
    input logic  [PIN_W-1:0] pin_add_count,
    input logic              pin_drop,
    input slot_t             pin_drop_slot,

    // Idle time base
    input logic idle_tick
);

  line_tag_t tags[SLOTS];
  logic [PIN_W-1:0] pins[SLOTS];
  logic [CACHE_WAYS-1:0][LRU_W-1:0] ages[CACHE_SETS];
  logic [IDLE_W-1:0] idle[CACHE_LINES];

  logic [MSHRS-1:0] overflow_match;
  logic [PIN_W-1:0] pins_after_add;
  logic [PIN_W-1:0] pins_after_drop;
  logic same_slot;

  // Read one set
  always_comb begin
    for (int w = 0; w < CACHE_WAYS; w++) begin
      set_tags[w] = tags[{1'b0, read_set, way_t'(w)}];
      set_pins[w] = pins[{1'b0, read_set, way_t'(w)}];
      set_cold[w] = idle[{read_set, way_t'(w)}] >= COLD_IDLE;
    end
    set_ages = ages[read_set];
  end

  // Search the overflow lines
  always_comb begin
    overflow_index = '0;
    for (int m = 0; m < MSHRS; m++) begin
      overflow_match[m] = tags[CACHE_LINES+m].valid && tags[CACHE_LINES+m].sa == read_sa;
    end
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (overflow_match[m]) begin
        overflow_index = mshr_t'(m);
      end
    end
  end
  assign overflow_hit = |overflow_match;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      overflow_valid[m] = tags[CACHE_LINES+m].valid;
    end
  end

  assign slot_tag  = tags[read_slot];
  assign slot_pins = pins[read_slot];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      versions[s] = tags[s].version;
    end
  end

  // Write tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        tags[s].valid   <= 1'b0;
        tags[s].filling <= 1'b0;
        tags[s].locked  <= 1'b0;
        tags[s].version <= 1'b0;
      end
    end else if (tag_write) begin
      tags[tag_slot] <= tag_data;
    end
  end

  // Count pins, with an add and a drop on one slot cancelling
  assign same_slot = pin_add && pin_drop && pin_add_slot == pin_drop_slot;
  assign pins_after_add = pins[pin_add_slot] + pin_add_count - PIN_W'(same_slot);
  assign pins_after_drop = pins[pin_drop_slot] - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        pins[s] <= '0;
      end
    end else begin
      if (pin_drop && !same_slot) begin
        pins[pin_drop_slot] <= pins_after_drop;
      end
      if (pin_add) begin
        pins[pin_add_slot] <= pins_after_add;
      end
    end
  end

  // Age order and idle time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < CACHE_SETS; s++) begin
        for (int w = 0; w < CACHE_WAYS; w++) begin
          ages[s][w] <= LRU_W'(w);
        end
      end
      for (int l = 0; l < CACHE_LINES; l++) begin
        idle[l] <= '0;
      end
    end else begin
      if (idle_tick) begin
        for (int l = 0; l < CACHE_LINES; l++) begin
          if (idle[l] < COLD_IDLE) begin
            idle[l] <= idle[l] + 1'b1;
          end
        end
      end
      if (touch && touch_slot < SLOT_W'(CACHE_LINES)) begin
        ages[touch_slot[SLOT_W-2:CACHE_WAY_W]] <= lru_touch(
            ages[touch_slot[SLOT_W-2:CACHE_WAY_W]], touch_slot[CACHE_WAY_W-1:0]
        );
        idle[touch_slot[SLOT_W-2:0]] <= '0;
      end
    end
  end

endmodule
