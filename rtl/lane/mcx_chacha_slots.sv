// ChaCha20 key slots and block issue

module mcx_chacha_slots
  import mcx_chacha_pkg::*;
#(
    parameter int unsigned KEY_SLOTS = CHACHA_KEY_SLOTS,
    parameter int unsigned ROW_COUNT_W = 9,
    parameter int unsigned BLOCK_COUNT_W = 11,
    parameter int unsigned KEY_DEPTH = 8,
    parameter int unsigned ROW_DEPTH = 24,
    parameter int unsigned URGENT_ROWS = 12,
    localparam int unsigned SideWidth = 1 + BLOCK_COUNT_W
) (
    input logic clk,
    input logic rst_n,

    // Jobs
    input  logic                      job_take,
    output logic                      slot_free,
    input  logic [  CHACHA_KEY_W-1:0] job_key,
    input  logic [CHACHA_NONCE_W-1:0] job_nonce,
    input  logic [   ROW_COUNT_W-1:0] job_rows,
    input  logic [ BLOCK_COUNT_W-1:0] job_message_blocks,

    // Credit returns from the Poly1305 key buffer and the keystream buffer
    input logic key_taken,
    input logic row_taken,

    // Generator requests
    output logic                        gen_valid,
    input  logic                        gen_ready,
    output logic [    CHACHA_KEY_W-1:0] gen_key,
    output logic [  CHACHA_NONCE_W-1:0] gen_nonce,
    output logic [CHACHA_COUNTER_W-1:0] gen_counter,
    output logic [       SideWidth-1:0] gen_side
);

  localparam int unsigned SlotWidth = KEY_SLOTS > 1 ? $clog2(KEY_SLOTS) : 1;
  localparam int unsigned HeldWidth = $clog2(KEY_SLOTS + 1);
  localparam int unsigned KeyCreditWidth = $clog2(KEY_DEPTH + 1);
  localparam int unsigned RowCreditWidth = $clog2(ROW_DEPTH + 1);
  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(KEY_SLOTS - 1);

  // Slot contents
  logic [CHACHA_KEY_W-1:0] slot_key[KEY_SLOTS];
  logic [CHACHA_NONCE_W-1:0] slot_nonce[KEY_SLOTS];
  logic [ROW_COUNT_W-1:0] slot_rows[KEY_SLOTS];
  logic [BLOCK_COUNT_W-1:0] slot_message_blocks[KEY_SLOTS];

  // Slot pointers, in job order: taken at entry, block 0 issued, last block issued
  logic [SlotWidth-1:0] entry_slot;
  logic [SlotWidth-1:0] key_slot;
  logic [SlotWidth-1:0] stream_slot;
  logic [HeldWidth-1:0] held;
  logic [HeldWidth-1:0] keys_waiting;
  logic [HeldWidth-1:0] streams_waiting;
  logic [ROW_COUNT_W-1:0] row_count;

  // Credits
  logic [KeyCreditWidth-1:0] key_credit;
  logic [RowCreditWidth-1:0] row_credit;

  // Issue
  logic key_pending;
  logic stream_pending;
  logic row_pending;
  logic row_starved;
  logic hold_key;
  logic hold_row;
  logic send_key;
  logic [SlotWidth-1:0] issue_slot;
  logic issue_key;
  logic issue_row;
  logic [ROW_COUNT_W-1:0] stream_rows;
  logic stream_done;

  // Fill a slot at job entry
  always_ff @(posedge clk) begin
    if (job_take) begin
      slot_key[entry_slot] <= job_key;
      slot_nonce[entry_slot] <= job_nonce;
      slot_rows[entry_slot] <= job_rows;
      slot_message_blocks[entry_slot] <= job_message_blocks;
    end
  end

  assign slot_free = held != HeldWidth'(KEY_SLOTS);

  // Pick the next block

  // Block 0 of a new job goes ahead of the payload of older jobs, except while the payload in
  // flight and buffered is short of the generator round trip, when the text would soon wait on
  // it. A request that the generator has not taken yet is held, so it never changes under a low
  // ready.
  assign key_pending = keys_waiting != '0 && key_credit != '0;
  assign stream_pending = streams_waiting != '0;
  assign stream_rows = slot_rows[stream_slot];
  assign row_pending = stream_pending && stream_rows != '0 && row_credit != '0;
  assign row_starved = row_pending && row_credit > RowCreditWidth'(ROW_DEPTH - URGENT_ROWS);
  assign send_key = key_pending && !hold_row && (hold_key || !row_starved);
  assign issue_slot = send_key ? key_slot : stream_slot;

  assign gen_valid = rst_n && (send_key || row_pending);
  assign gen_key = slot_key[issue_slot];
  assign gen_nonce = slot_nonce[issue_slot];
  assign gen_counter = send_key ? '0 : CHACHA_COUNTER_W'(row_count) + 1'b1;
  assign gen_side = send_key ? {1'b1, slot_message_blocks[key_slot]} : '0;

  assign issue_key = gen_ready && send_key;
  assign issue_row = gen_ready && !send_key && row_pending;

  // A job without text frees its slot once block 0 is out
  assign stream_done = stream_pending &&
      (stream_rows == '0 || (issue_row && row_count + 1'b1 == stream_rows));

  // Pointers and counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_slot <= '0;
      key_slot <= '0;
      stream_slot <= '0;
      held <= '0;
      keys_waiting <= '0;
      streams_waiting <= '0;
      row_count <= '0;
      hold_key <= 1'b0;
      hold_row <= 1'b0;
    end else begin
      if (job_take) begin
        entry_slot <= entry_slot == LastSlot ? '0 : entry_slot + 1'b1;
      end
      if (issue_key) begin
        key_slot <= key_slot == LastSlot ? '0 : key_slot + 1'b1;
      end
      if (stream_done) begin
        stream_slot <= stream_slot == LastSlot ? '0 : stream_slot + 1'b1;
      end
      held <= held + HeldWidth'(job_take) - HeldWidth'(stream_done);
      keys_waiting <= keys_waiting + HeldWidth'(job_take) - HeldWidth'(issue_key);
      streams_waiting <= streams_waiting + HeldWidth'(issue_key) - HeldWidth'(stream_done);
      row_count <= stream_done ? '0 : row_count + ROW_COUNT_W'(issue_row);
      hold_key <= send_key && !gen_ready;
      hold_row <= row_pending && !send_key && !gen_ready;
    end
  end

  // Reserve buffer space at issue, so the generator output is never held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_credit <= KeyCreditWidth'(KEY_DEPTH);
      row_credit <= RowCreditWidth'(ROW_DEPTH);
    end else begin
      key_credit <= key_credit - KeyCreditWidth'(issue_key) + KeyCreditWidth'(key_taken);
      row_credit <= row_credit - RowCreditWidth'(issue_row) + RowCreditWidth'(row_taken);
    end
  end

endmodule
