// Packet descriptors and linked lists
module mcx_sched_lists
  import mcx_pkg::*;
  import mcx_sched_pkg::*;
#(
    parameter int unsigned TENANT_COUNT = TENANTS,
    // Queues, MSHR lists and pending lists, numbered as in the package
    localparam int unsigned MshrFirst = TENANT_COUNT * DIRS,
    localparam int unsigned PendingFirst = MshrFirst + MSHRS,
    localparam int unsigned ParkFirst = PendingFirst + TENANT_COUNT + LEASE_HOLDS,
    localparam int unsigned ListCount = ParkFirst + 2 * PARK_HOLDS
) (
    input logic clk,
    input logic rst_n,

    input logic      append_valid,
    input list_t     append_list,
    input pkt_desc_t append_desc,
    // A parked packet goes back onto a list with the descriptor it already has
    input logic      append_link_only,
    input page_t     append_page,
    input pkt_len_t  append_length,

    input logic  splice_valid,
    input list_t splice_source,
    input logic  splice_keep_mark,
    input mark_t splice_mark,
    input list_t splice_target,

    input list_t [CANDIDATES-1:0] candidate_list,

    input  logic                      pop_valid,
    input  logic      [   CAND_W-1:0] pop_select,
    output pkt_len_t                  pop_length,
    output page_t                     pop_page,
    output pkt_desc_t                 read_desc,
    output logic      [ListCount-1:0] nonempty,

    // Tail of one list, for the mark of a lease-end hold
    input  list_t peek_list,
    output page_t peek_tail
);

  page_t head[ListCount];
  mark_t head_mark[ListCount];
  page_t tail[ListCount];
  page_t [CANDIDATES-1:0] candidate_head;
  pkt_len_t [CANDIDATES-1:0] candidate_length;
  mark_t [CANDIDATES-1:0] candidate_mark;
  mark_t splice_head_mark;

  // Head lengths of the queue and fill lists and of the park lists sit in two arrays, so neither
  // passes the size of an array that synthesis builds from registers
  localparam int unsigned QueueIndexW = $clog2(ParkFirst);
  pkt_len_t queue_length[ParkFirst];
  pkt_len_t park_length[ListCount-ParkFirst];

  // Head taken from the link read of the previous pop
  logic fix_valid;
  list_t fix_list;
  link_t link_read;
  mark_t fix_mark;

  logic link_write;
  page_t link_write_addr;
  link_t link_write_data;
  page_t append_head;
  pkt_len_t append_len;

  list_t pop_list;
  logic pop_last;
  mark_t pop_mark;
  mark_t read_mark;
  pkt_desc_t stored_desc;
  logic splice_take;
  pkt_len_t splice_length;
  logic [PARK_W:0] splice_park_slot;
  logic [QueueIndexW-1:0] splice_queue_slot;

  // Only the low bits index a queue or fill list, so the top bit of the list is unused here
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [QueueIndexW-1:0] queue_index(input list_t list);
    return QueueIndexW'(list);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [PARK_W:0] park_index(input list_t list);
    return (PARK_W + 1)'(list - list_t'(ParkFirst));
  endfunction

  // Mark of the entry after the one popped last
  assign fix_mark = link_read.carry ? read_mark : link_read.mark;

  // Effective heads of the candidates
  for (genvar c = 0; c < CANDIDATES; c++) begin : g_candidate
    logic fixing;
    logic [PARK_W:0] park_slot;
    logic [QueueIndexW-1:0] queue_slot;
    pkt_len_t stored_length;
    assign fixing = fix_valid && fix_list == candidate_list[c];
    assign park_slot = park_index(candidate_list[c]);
    assign queue_slot = queue_index(candidate_list[c]);
    assign stored_length = candidate_list[c] >= list_t'(ParkFirst) ? park_length[park_slot] :
        queue_length[queue_slot];
    assign candidate_head[c] = fixing ? link_read.next : head[candidate_list[c]];
    assign candidate_length[c] = fixing ? link_read.length : stored_length;
    assign candidate_mark[c] = fixing ? fix_mark : head_mark[candidate_list[c]];
  end

  // Pop
  assign pop_list = candidate_list[pop_select];
  assign pop_page = candidate_head[pop_select];
  assign pop_length = candidate_length[pop_select];
  assign pop_mark = candidate_mark[pop_select];
  assign pop_last = pop_page == tail[pop_list];

  // Splice takes the whole source list. A hold list keeps the marks it was given.
  assign splice_take = splice_valid && nonempty[splice_source];
  assign splice_park_slot = park_index(splice_source);
  assign splice_queue_slot = queue_index(splice_source);
  assign splice_length = splice_source >= list_t'(ParkFirst) ? park_length[splice_park_slot] :
      queue_length[splice_queue_slot];
  assign splice_head_mark = splice_keep_mark ? head_mark[splice_source] : splice_mark;

  assign append_head = append_link_only ? append_page : append_desc.pkt.head;
  assign append_len = append_link_only ? append_length : append_desc.pkt.length;
  assign peek_tail = tail[peek_list];

  // Link writes: an append or a splice onto a non-empty list
  always_comb begin
    link_write = 1'b0;
    link_write_addr = tail[append_list];
    link_write_data = '{
        next: append_head,
        length: append_len,
        carry: append_list >= list_t'(MshrFirst) && append_list < list_t'(PendingFirst),
        mark: '0
    };
    if (append_valid) begin
      link_write = nonempty[append_list];
    end else if (splice_take) begin
      link_write = nonempty[splice_target];
      link_write_addr = tail[splice_target];
      link_write_data = '{
          next: head[splice_source],
          length: splice_length,
          carry: 1'b0,
          mark: splice_head_mark
      };
    end
  end

  // List state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nonempty  <= '0;
      fix_valid <= 1'b0;
      fix_list  <= '0;
    end else begin
      fix_valid <= pop_valid && !pop_last;
      fix_list  <= pop_list;

      // Settle the head read by the previous pop
      if (fix_valid) begin
        head[fix_list] <= link_read.next;
        if (fix_list >= list_t'(ParkFirst)) begin
          park_length[park_index(fix_list)] <= link_read.length;
        end else begin
          queue_length[queue_index(fix_list)] <= link_read.length;
        end
        head_mark[fix_list] <= fix_mark;
      end

      // Pop the last entry
      if (pop_valid && pop_last) begin
        nonempty[pop_list] <= 1'b0;
      end

      // Append one descriptor
      if (append_valid) begin
        tail[append_list] <= append_head;
        nonempty[append_list] <= 1'b1;
        if (!nonempty[append_list] || (pop_valid && pop_last && pop_list == append_list)) begin
          head[append_list] <= append_head;
          if (append_list >= list_t'(ParkFirst)) begin
            park_length[park_index(append_list)] <= append_len;
          end else begin
            queue_length[queue_index(append_list)] <= append_len;
          end
          head_mark[append_list] <= '0;
        end
      end else if (splice_take) begin
        tail[splice_target] <= tail[splice_source];
        nonempty[splice_target] <= 1'b1;
        nonempty[splice_source] <= 1'b0;
        if (!nonempty[splice_target] || (pop_valid && pop_last && pop_list == splice_target)) begin
          head[splice_target] <= head[splice_source];
          if (splice_target >= list_t'(ParkFirst)) begin
            park_length[park_index(splice_target)] <= splice_length;
          end else begin
            queue_length[queue_index(splice_target)] <= splice_length;
          end
          head_mark[splice_target] <= splice_head_mark;
        end
      end
    end
  end

  // Descriptors by head page
  mcx_ram_1r1w #(
      .DEPTH(PAGES),
      .WIDTH($bits(pkt_desc_t))
  ) u_desc_ram (
      .clk  (clk),
      .ren  (pop_valid),
      .raddr(pop_page),
      .rdata(stored_desc),
      .wen  (append_valid && !append_link_only),
      .waddr(append_desc.pkt.head),
      .wdata(append_desc)
  );

  // Mark of the descriptor being read, which turns a parked packet of an unusable fill into a drop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_mark <= '0;
    end else if (pop_valid) begin
      read_mark <= pop_mark;
    end
  end

  always_comb begin
    read_desc = stored_desc;
    if (read_mark.drop) begin
      read_desc.action = ACTION_DROP;
      read_desc.drop_reason = read_mark.reason;
    end
  end

  // Next page and its length
  mcx_ram_1r1w #(
      .DEPTH(PAGES),
      .WIDTH($bits(link_t))
  ) u_link_ram (
      .clk  (clk),
      .ren  (pop_valid),
      .raddr(pop_page),
      .rdata(link_read),
      .wen  (link_write),
      .waddr(link_write_addr),
      .wdata(link_write_data)
  );

endmodule
