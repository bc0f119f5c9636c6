// Context cache tags, pin counts and ages
module mcx_cache_tags
  import mcx_pkg::*;
  import mcx_cache_pkg::*;
#(
    // Sets held, fewer than the package's only to lay the block out at a reduced size. The set
    // numbers of the ports keep the package's width and their upper bits alias then.
    parameter int unsigned SETS = CACHE_SETS
) (
    input logic clk,
    input logic rst_n,

    // Set and overflow read
    input  set_t                                  read_set,
    input  set_t                                  read_set_next,
    input  logic                                  read_taken,
    input  sa_t                                   read_sa,
    output line_tag_t [CACHE_WAYS-1:0]            set_tags,
    output logic      [CACHE_WAYS-1:0]            set_pinned,
    output logic      [CACHE_WAYS-1:0][LRU_W-1:0] set_ages,
    output logic      [CACHE_WAYS-1:0]            set_cold,
    output logic                                  overflow_hit,
    output mshr_t                                 overflow_index,
    output line_tag_t                             overflow_found,
    output logic      [     MSHRS-1:0]            overflow_valid,

    // Overflow tag of the item in the read stage, pins of the item in the decision stage
    input  mshr_t                 overflow_line,
    output line_tag_t             overflow_tag,
    input  slot_t                 pins_slot,
    output logic      [PIN_W-1:0] slot_pins,
    output logic                  slot_unpinned,

    // Line versions for dispatch
    output logic [SLOTS-1:0] versions,

    // Tag write, with the rest of the set as the writer last saw it
    input logic                       tag_write,
    input slot_t                      tag_slot,
    input line_tag_t                  tag_data,
    input line_tag_t [CACHE_WAYS-1:0] tag_row,

    // Use of a line
    input logic  touch,
    input slot_t touch_slot,

    // Pin counts, with the add registered a cycle after its decision
    input logic              pin_add,
    input slot_t             pin_add_slot,
    input logic  [PIN_W-1:0] pin_add_count,
    input logic              pin_drop,
    input slot_t             pin_drop_slot,

    // Idle time base
    input logic idle_tick
);

  localparam int unsigned Lines = SETS * CACHE_WAYS;
  localparam int unsigned Slots = Lines + MSHRS;
  localparam int unsigned SetW = $clog2(SETS);
  localparam int unsigned LineW = SetW + CACHE_WAY_W;
  localparam int unsigned PinW = $clog2(Slots);
  localparam int unsigned RowWidth = CACHE_WAYS * $bits(line_tag_t);
  localparam int unsigned PinReads = 3;
  localparam int unsigned PinWrites = 2;
  localparam int unsigned PinRowWidth = $clog2((Slots + CACHE_WAYS - 1) / CACHE_WAYS);

  typedef logic [SetW-1:0] held_set_t;
  typedef logic [LineW-1:0] line_t;
  typedef logic [PinW-1:0] pin_slot_t;

  line_tag_t overflow_tags[MSHRS];
  logic [Lines-1:0] line_valid;
  logic [Lines-1:0] line_versions;
  logic [MSHRS-1:0] overflow_versions;
  held_set_t held_set;
  held_set_t touch_set;
  line_t touch_line;
  logic [CACHE_WAYS-1:0][PIN_W-1:0] set_pins;
  pin_slot_t [PinReads-1:0] pin_read_slot;
  logic [PinReads-1:0][PIN_W-1:0] pin_read_count;
  logic [PIN_W-1:0] pins_at_slot;
  logic [PIN_W-1:0] pins_at_add;
  logic [PIN_W-1:0] pins_at_drop;
  logic [PinWrites-1:0] pin_write;
  pin_slot_t [PinWrites-1:0] pin_write_slot;
  logic [PinWrites-1:0][PIN_W-1:0] pin_write_count;
  logic [CACHE_WAYS-1:0][LRU_W-1:0] ages[SETS];
  logic [IDLE_W-1:0] idle[Lines];

  logic line_write;
  set_t write_set;
  line_tag_t [CACHE_WAYS-1:0] write_row;
  logic [RowWidth-1:0] ram_rdata;
  line_tag_t [CACHE_WAYS-1:0] read_row;
  logic loaded;
  line_tag_t [CACHE_WAYS-1:0] held_row;
  line_tag_t [CACHE_WAYS-1:0] base_row;
  logic bypass_valid;
  set_t bypass_set;
  line_tag_t [CACHE_WAYS-1:0] bypass_row;

  logic [MSHRS-1:0] overflow_match;
  logic [PIN_W-1:0] pins_after_add;
  logic [PIN_W-1:0] pins_after_drop;
  logic same_slot;

  // Line of a way slot, and pin entry of any slot, in the sets held
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic line_t line_of(input slot_t slot);
    return slot[LineW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic pin_slot_t pin_slot_of(input slot_t slot);
    return slot < SLOT_W'(CACHE_LINES) ? pin_slot_t'(line_of(slot)) :
        pin_slot_t'(Lines) + pin_slot_t'(slot[MSHR_W-1:0]);
  endfunction

  // Line tags, one row of eight ways per set
  assign line_write = tag_write && tag_slot < SLOT_W'(CACHE_LINES);
  assign write_set  = tag_slot[SLOT_W-2:CACHE_WAY_W];

  always_comb begin
    for (int w = 0; w < CACHE_WAYS; w++) begin
      write_row[w] = way_t'(w) == tag_slot[CACHE_WAY_W-1:0] ? tag_data : tag_row[w];
    end
  end

  mcx_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(RowWidth)
  ) u_ram (
      .clk  (clk),
      .ren  (1'b1),
      .raddr(read_set_next[SetW-1:0]),
      .rdata(ram_rdata),
      .wen  (line_write),
      .waddr(write_set[SetW-1:0]),
      .wdata(write_row)
  );

  // The RAM answers for a new item, and the row is held for an item that stays. Either misses a
  // write on the edge before, so take the row from that write instead.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bypass_valid <= 1'b0;
      loaded <= 1'b0;
    end else begin
      bypass_valid <= line_write;
      loaded <= read_taken;
    end
    bypass_set <= write_set;
    bypass_row <= write_row;
    held_row   <= read_row;
  end

  assign base_row = loaded ? ram_rdata : held_row;
  assign read_row = bypass_valid && bypass_set == read_set ? bypass_row : base_row;

  // Valid and version bits stay in flops: they are reset, and dispatch reads versions by slot
  assign held_set = read_set[SetW-1:0];

  always_comb begin
    for (int w = 0; w < CACHE_WAYS; w++) begin
      set_tags[w] = line_valid[{held_set, way_t'(w)}] ? read_row[w] : '0;
      set_tags[w].valid = line_valid[{held_set, way_t'(w)}];
      set_tags[w].version = line_versions[{held_set, way_t'(w)}];
      set_pinned[w] = set_pins[w] != '0 || (pin_add && pin_add_slot == {1'b0, read_set, way_t'(w)});
      set_cold[w] = idle[{held_set, way_t'(w)}] >= COLD_IDLE;
    end
    set_ages = ages[held_set];
  end

  // Search the overflow lines. An SA holds at most one line, so the matches select its tag.
  always_comb begin
    overflow_index = '0;
    overflow_found = '0;
    for (int m = 0; m < MSHRS; m++) begin
      overflow_match[m] = overflow_tags[m].valid && overflow_tags[m].sa == read_sa;
      overflow_valid[m] = overflow_tags[m].valid;
      overflow_found = overflow_found | (overflow_match[m] ? overflow_tags[m] : '0);
    end
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (overflow_match[m]) begin
        overflow_index = mshr_t'(m);
      end
    end
  end
  assign overflow_hit = |overflow_match;

  // Count the add still on its way into the pins that the decision reads
  assign overflow_tag = overflow_tags[overflow_line];
  assign slot_pins = pins_at_slot + (pin_add && pin_add_slot == pins_slot ? pin_add_count : '0);
  assign slot_unpinned = pins_at_slot == '0 && !(pin_add && pin_add_slot == pins_slot);

  // Versions by slot number, the ways of the sets not held aliasing the held ones
  always_comb begin
    for (int l = 0; l < CACHE_LINES; l++) begin
      versions[l] = line_versions[line_of(SLOT_W'(l))];
    end
    for (int m = 0; m < MSHRS; m++) begin
      versions[CACHE_LINES+m] = overflow_versions[m];
    end
  end

  // Write tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= '0;
      line_versions <= '0;
      overflow_versions <= '0;
      for (int m = 0; m < MSHRS; m++) begin
        overflow_tags[m].valid   <= 1'b0;
        overflow_tags[m].filling <= 1'b0;
        overflow_tags[m].locked  <= 1'b0;
        overflow_tags[m].version <= 1'b0;
      end
    end else if (tag_write) begin
      if (line_write) begin
        line_valid[line_of(tag_slot)] <= tag_data.valid;
        line_versions[line_of(tag_slot)] <= tag_data.version;
      end else begin
        overflow_tags[tag_slot[MSHR_W-1:0]] <= tag_data;
        overflow_versions[tag_slot[MSHR_W-1:0]] <= tag_data.version;
      end
    end
  end

  // Pin counts

  // Keep the counts in flops, because the set read, the decision read and both updates each need
  // a port in every cycle, which two-port RAMs would serve only as six copies
  assign pin_read_slot = {
    pin_slot_of(pin_drop_slot), pin_slot_of(pin_add_slot), pin_slot_of(pins_slot)
  };
  assign pins_at_slot = pin_read_count[0];
  assign pins_at_add = pin_read_count[1];
  assign pins_at_drop = pin_read_count[2];

  mcx_regfile #(
      .DEPTH    (Slots),
      .WIDTH    (PIN_W),
      .ROW_WORDS(CACHE_WAYS),
      .READS    (PinReads),
      .WRITES   (PinWrites)
  ) u_pins (
      .clk       (clk),
      .rst_n     (rst_n),
      .row_addr  (PinRowWidth'(held_set)),
      .row_data  (set_pins),
      .read_addr (pin_read_slot),
      .read_data (pin_read_count),
      .write_en  (pin_write),
      .write_addr(pin_write_slot),
      .write_data(pin_write_count)
  );

  // Count pins, with an add and a drop on one slot cancelling
  assign same_slot = pin_add && pin_drop && pin_add_slot == pin_drop_slot;
  assign pins_after_add = pins_at_add + pin_add_count - PIN_W'(same_slot);
  assign pins_after_drop = pins_at_drop - 1'b1;
  assign pin_write = {pin_add, pin_drop && !same_slot};
  assign pin_write_slot = {pin_slot_of(pin_add_slot), pin_slot_of(pin_drop_slot)};
  assign pin_write_count = {pins_after_add, pins_after_drop};

  // Age order and idle time
  assign touch_line = line_of(touch_slot);
  assign touch_set = touch_line[LineW-1:CACHE_WAY_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < CACHE_WAYS; w++) begin
          ages[s][w] <= LRU_W'(w);
        end
      end
      for (int l = 0; l < Lines; l++) begin
        idle[l] <= '0;
      end
    end else begin
      if (idle_tick) begin
        for (int l = 0; l < Lines; l++) begin
          if (idle[l] < COLD_IDLE) begin
            idle[l] <= idle[l] + 1'b1;
          end
        end
      end
      if (touch && touch_slot < SLOT_W'(CACHE_LINES)) begin
        ages[touch_set]  <= lru_touch(ages[touch_set], touch_slot[CACHE_WAY_W-1:0]);
        idle[touch_line] <= '0;
      end
    end
  end

endmodule
