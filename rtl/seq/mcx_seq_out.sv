// Outbound sequence numbers and leases

module mcx_seq_out
  import mcx_pkg::*;
  import mcx_seq_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                [AXI_ADDR_W-1:0] ctx_base,
    input  logic                [          31:0] seq_lease,
    // Dispatch read and take
    input  logic                                 read_valid,
    input  slot_t                                read_slot,
    output seq_t                                 read_seq,
    output seq_t                                 read_lease_end,
    output logic                                 read_lease_pending,
    input  logic                                 take_valid,
    input  slot_t                                take_slot,
    input  seq_t                                 take_next,
    // Fill
    input  logic                                 fill_valid,
    output logic                                 fill_ready,
    input  slot_t                                fill_slot,
    input  sa_t                                  fill_sa,
    input  tenant_t                              fill_tenant,
    input  logic                                 fill_outbound,
    input  seq_t                                 fill_seq,
    input  logic                                 fill_expired,
    // Write-back read, answered in the next cycle
    input  logic                                 wb_valid,
    output logic                                 wb_ready,
    input  slot_t                                wb_slot,
    output seq_t                                 wb_seq,
    output logic                                 wb_expired,
    // Lease write of a fill queued, and any lease write answered
    output logic                                 lease_fill_valid,
    output slot_t                                lease_fill_slot,
    output logic                                 lease_done_valid,
    output slot_t                                lease_done_slot,
    // Slot expired by a lease write error, and the errors for the event writer
    output logic                                 expire_valid,
    output slot_t                                expire_slot,
    output logic                                 report_valid,
    input  logic                                 report_ready,
    output lease_owner_t                         report_owner,
    // Access counters
    output logic                                 count_read,
    output logic                                 count_write,
           mcx_mem_wr_if.client                  mem
);

  logic [31:0] lease_q;
  logic [31:0] half_q;

  logic next_ren;
  slot_t next_raddr;
  seq_t next_rdata;
  logic next_wen;
  slot_t next_waddr;
  seq_t next_wdata;
  lease_word_t lease_rdata;

  logic read_q;
  slot_t read_slot_q;
  lease_word_t lease_now;
  logic pending_now;
  seq_t room_left;
  logic renew;

  logic write_1;
  slot_t write_1_slot;
  lease_word_t write_1_word;
  logic write_2;
  slot_t write_2_slot;
  lease_word_t write_2_word;
  logic push_1_renew;
  logic push_1_fill;
  logic renew_want;

  // Renewals waiting for room, oldest at renewal_first
  logic [RENEWAL_DEPTH-1:0] renewal_valid;
  lease_write_t renewal_write[RENEWAL_DEPTH];
  logic [RENEWAL_W-1:0] renewal_first;
  logic [RENEWAL_W-1:0] renewal_next;
  logic [RENEWAL_COUNT_W-1:0] renewal_count;
  logic renewal_room;
  logic renewal_pop;
  logic read_waiting;
  logic wb_waiting;
  logic lease_push;
  lease_write_t lease_push_write;

  logic [LEASE_DEPTH-1:0] open_valid;
  slot_t open_slot[LEASE_DEPTH];
  logic read_open;
  logic wb_pending;
  logic [SLOTS-1:0] failed;

  // Per-slot flags padded to every slot number, so a read by any number stays in range
  logic [2**SLOT_W-1:0] failed_padded;
  logic restore_valid;
  slot_t restore_slot;
  logic failed_now;
  logic answer_last;
  logic error_valid;
  // Only the slot of a response is needed here
  /* verilator lint_off UNUSEDSIGNAL */
  lease_owner_t error_owner;
  /* verilator lint_on UNUSEDSIGNAL */
  logic lease_room;
  logic lease_fill_room;
  logic fill_take;

  // Lease length and renewal mark, registered off the register file
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lease_q <= SEQ_LEASE_RESET;
      half_q  <= SEQ_LEASE_RESET >> 1;
    end else begin
      lease_q <= seq_lease;
      half_q  <= seq_lease >> 1;
    end
  end

  // Next number per slot: dispatch reads first, takes write first
  assign next_ren   = read_valid || (wb_valid && wb_ready);
  assign next_raddr = read_valid ? read_slot : wb_slot;
  assign fill_take  = fill_valid && fill_ready;
  assign next_wen   = take_valid || fill_take;
  assign next_waddr = take_valid ? take_slot : fill_slot;
  assign next_wdata = take_valid ? take_next : fill_seq;

  mcx_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(SEQ_W)
  ) u_next (
      .clk  (clk),
      .ren  (next_ren),
      .raddr(next_raddr),
      .rdata(next_rdata),
      .wen  (next_wen),
      .waddr(next_waddr),
      .wdata(next_wdata)
  );

  // Lease ends per slot, read beside the number
  mcx_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH($bits(lease_word_t))
  ) u_lease_ends (
      .clk  (clk),
      .ren  (read_valid),
      .raddr(read_slot),
      .rdata(lease_rdata),
      .wen  (write_1),
      .waddr(write_1_slot),
      .wdata(write_1_word)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_slot_q <= read_slot;
    end
  end

  // Forward the lease words written this cycle and the cycle before
  always_comb begin
    lease_now = lease_rdata;
    if (write_2 && write_2_slot == read_slot_q) begin
      lease_now = write_2_word;
    end
    if (write_1 && write_1_slot == read_slot_q) begin
      lease_now = write_1_word;
    end
  end

  assign failed_padded = (2 ** SLOT_W)'(failed);

  // Look up the open lease writes and waiting renewals of the read slot and the write-back slot
  always_comb begin
    read_open = 1'b0;
    wb_pending = 1'b0;
    read_waiting = 1'b0;
    wb_waiting = 1'b0;
    for (int e = 0; e < LEASE_DEPTH; e++) begin
      if (open_valid[e] && open_slot[e] == read_slot_q) begin
        read_open = 1'b1;
      end
      if (open_valid[e] && open_slot[e] == wb_slot) begin
        wb_pending = 1'b1;
      end
    end
    for (int e = 0; e < RENEWAL_DEPTH; e++) begin
      if (renewal_valid[e] && renewal_write[e].owner.slot == read_slot_q) begin
        read_waiting = 1'b1;
      end
      if (renewal_valid[e] && renewal_write[e].owner.slot == wb_slot) begin
        wb_waiting = 1'b1;
      end
    end
  end

  // A lease decided last cycle counts as in flight before it lands, and so does a waiting renewal
  assign pending_now = read_open || read_waiting ||
      ((push_1_renew || push_1_fill) && write_1_slot == read_slot_q);
  assign read_seq = next_rdata;

  // After an error the end that memory last acknowledged stays in force
  assign read_lease_end = pending_now || failed_now ? lease_now.end_old : lease_now.end_new;

  // Renew at half the lease. The read may miss up to two takes, so the mark is a little late.
  // An end of 0 already runs to 2^64 and is never renewed. A renewal that finds the waiting list
  // full is tried again at the next read of its slot.
  assign room_left = lease_now.end_new - next_rdata;
  assign renew_want = read_q && !pending_now && !failed_now && lease_now.end_new != '0 &&
      room_left <= SEQ_W'(half_q);
  assign renew = renew_want && renewal_room;
  assign read_lease_pending = pending_now || renew;

  // Tell dispatch which fills wait for their lease, and when a slot's last open write is answered
  assign lease_fill_valid = push_1_fill;
  assign lease_fill_slot = write_1_slot;
  assign lease_done_valid = answer_last;
  assign lease_done_slot = error_owner.slot;

  // Fills go in a cycle with no renewal decision, no take and no expiry waiting to be raised. A
  // fill that writes a lease also waits while a renewal waits or would find only the places kept
  // for renewals, so misses can never keep a renewal waiting.
  assign fill_ready = rst_n && !read_q && !take_valid && !restore_valid &&
      (!fill_outbound || fill_expired ||
       (lease_fill_room && renewal_count == '0 && !push_1_renew));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_1 <= 1'b0;
      write_2 <= 1'b0;
      push_1_renew <= 1'b0;
      push_1_fill <= 1'b0;
    end else begin
      write_1 <= renew || fill_take;
      write_2 <= write_1;
      push_1_renew <= renew;
      push_1_fill <= fill_take && fill_outbound && !fill_expired;
    end
  end

  always_ff @(posedge clk) begin
    if (renew) begin
      write_1_slot <= read_slot_q;
      write_1_word.sa <= lease_now.sa;
      write_1_word.tenant <= lease_now.tenant;
      write_1_word.end_old <= lease_now.end_new;
      write_1_word.end_new <= lease_add(lease_now.end_new, lease_q);
    end else if (fill_take) begin
      write_1_slot <= fill_slot;
      write_1_word.sa <= fill_sa;
      write_1_word.tenant <= fill_tenant;
      write_1_word.end_old <= fill_seq;
      write_1_word.end_new <= fill_outbound ? lease_add(fill_seq, lease_q) : fill_seq;
    end
    write_2_slot <= write_1_slot;
    write_2_word <= write_1_word;
  end

  // Queue each renewal behind the ones already waiting
  assign renewal_room = int'(renewal_count) + int'(push_1_renew) < RENEWAL_DEPTH;
  assign renewal_pop  = renewal_count != '0 && lease_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      renewal_valid <= '0;
      renewal_first <= '0;
      renewal_next  <= '0;
      renewal_count <= '0;
    end else begin
      if (renewal_pop) begin
        renewal_valid[renewal_first] <= 1'b0;
        renewal_first <= renewal_first + 1'b1;
      end
      if (push_1_renew) begin
        renewal_valid[renewal_next] <= 1'b1;
        renewal_next <= renewal_next + 1'b1;
      end
      renewal_count <= renewal_count + RENEWAL_COUNT_W'(push_1_renew) -
          RENEWAL_COUNT_W'(renewal_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push_1_renew) begin
      renewal_write[renewal_next] <= '{
          owner: '{slot: write_1_slot, sa: write_1_word.sa, tenant: write_1_word.tenant},
          value: write_1_word.end_new
      };
    end
  end

  // A waiting renewal takes any free place, and a fill pushes only when none waits
  assign lease_push = renewal_pop || push_1_fill;
  always_comb begin
    if (renewal_pop) begin
      lease_push_write = renewal_write[renewal_first];
    end else begin
      lease_push_write = '{
          owner: '{slot: write_1_slot, sa: write_1_word.sa, tenant: write_1_word.tenant},
          value: write_1_word.end_new
      };
    end
  end

  mcx_seq_lease u_lease (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_base(ctx_base),
      .push_valid(lease_push),
      .push_write(lease_push_write),
      .room(lease_room),
      .fill_room(lease_fill_room),
      .open_valid(open_valid),
      .open_slot(open_slot),
      .answer_last(answer_last),
      .error_valid(error_valid),
      .error_owner(error_owner),
      .report_valid(report_valid),
      .report_ready(report_ready),
      .report_owner(report_owner),
      .mem(mem)
  );

  // Slots whose last lease write had an error, until a fill of a record that does not say so.
  // A fill of a record that does writes no lease.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (fill_take && fill_slot == SLOT_W'(s)) begin
          failed[s] <= fill_expired;
        end
        if (error_valid && error_owner.slot == SLOT_W'(s)) begin
          failed[s] <= 1'b1;
        end
      end
    end
  end

  // Raise the expiry of such a fill again for the statistics unit, after any error response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restore_valid <= 1'b0;
    end else if (fill_take) begin
      restore_valid <= fill_expired;
    end else if (!error_valid) begin
      restore_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_take) begin
      restore_slot <= fill_slot;
    end
  end

  // Pending clears as the error is registered, so the error stands in for the flag in that cycle
  assign failed_now = failed_padded[read_slot_q] ||
      (error_valid && error_owner.slot == read_slot_q);
  assign expire_valid = error_valid || restore_valid;
  assign expire_slot = error_valid ? error_owner.slot : restore_slot;

  // A write-back waits for the slot's lease response and its last take
  assign wb_ready = rst_n && !read_valid && !wb_pending && !wb_waiting &&
      !(push_1_renew && write_1_slot == wb_slot) && !(take_valid && take_slot == wb_slot);
  assign wb_seq = next_rdata;

  // The expiry flag is answered beside the number, in the cycle after the read
  always_ff @(posedge clk) begin
    if (wb_valid && wb_ready) begin
      wb_expired <= failed_padded[wb_slot] || (error_valid && error_owner.slot == wb_slot);
    end
  end

  assign count_read  = next_ren;
  assign count_write = next_wen;

endmodule
