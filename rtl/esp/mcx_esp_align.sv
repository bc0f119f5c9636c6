// Input splitter and payload aligner

module mcx_esp_align
  import mcx_pkg::*;
#(
    localparam int unsigned BlockIndexWidth = PKT_LEN_W - 4,
    localparam int unsigned CountWidth = 5
) (
    input logic clk,
    input logic rst_n,

    // Packet at the align pointer
    input  logic           job_valid,
    input  dir_e           job_dir,
    input  logic           job_transport,
    input  logic           job_lead,
    input  pkt_len_t       job_strip,
    input  pkt_len_t       job_text_start,
    input  pkt_len_t       job_text_end,
    input  offset_t        job_next_header_offset,
    input  logic     [7:0] job_next_header,
    input  logic     [1:0] job_pad,
    input  seq_t           job_seq,
    output logic           job_done,

    // Input blocks
    input  logic                       block_valid,
    output logic                       block_ready,
    input  logic [    AES_BLOCK_W-1:0] block_data,
    input  logic [BlockIndexWidth-1:0] block_index,
    input  logic                       block_last,

    // Prefix kept in front of the header template
    output logic                   prefix_valid,
    input  logic                   prefix_ready,
    output logic [AES_BLOCK_W-1:0] prefix_data,
    output logic [ CountWidth-1:0] prefix_bytes,
    output logic                   prefix_last,

    // Text chunks for the cipher
    output logic                   text_valid,
    input  logic                   text_ready,
    output logic [AES_BLOCK_W-1:0] text_data,
    output logic [ CountWidth-1:0] text_bytes,
    output logic                   text_last,

    // Received ICV, one per packet, meaningful inbound only
    output logic                   icv_valid,
    input  logic                   icv_ready,
    output logic [AES_BLOCK_W-1:0] icv
);

  localparam int unsigned BLOCK_BYTES = AES_BLOCK_W / 8;

  pkt_len_t base;
  // Only the low bits reach the chunk count, which is at most one block
  // verilator lint_off UNUSEDSIGNAL
  pkt_len_t prefix_count;
  // verilator lint_on UNUSEDSIGNAL
  pkt_len_t text_low;
  pkt_len_t text_high;

  logic has_prefix;
  logic has_text;
  logic last_text;
  logic lead_sent;
  logic trailer_pending;
  logic lead_now;
  logic consume;
  logic [7:0] captured_next_header;
  logic [7:0] trailer_next_header;
  logic [AES_BLOCK_W-1:0] icv_held;
  logic [AES_BLOCK_W-1:0] icv_next;
  logic [AES_BLOCK_W-1:0] trailer;
  logic [AES_BLOCK_W-1:0] lead;
  logic icv_space;
  logic inbound;
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] icv_count;
  // verilator lint_on UNUSEDSIGNAL

  assign inbound = job_dir == DIR_IN;

  // Byte ranges of this block
  assign base = {block_index, 4'b0000};
  assign has_prefix = job_strip > base;
  assign prefix_count = job_strip - base >= pkt_len_t'(BLOCK_BYTES) ? pkt_len_t'(BLOCK_BYTES) :
      job_strip - base;
  assign text_low = job_text_start > base ? job_text_start - base : '0;
  assign text_high = job_text_end - base >= pkt_len_t'(BLOCK_BYTES) ? pkt_len_t'(BLOCK_BYTES) :
      job_text_end - base;
  assign has_text = job_text_end > base && text_low < pkt_len_t'(BLOCK_BYTES);
  assign last_text = has_text && job_text_end <= base + pkt_len_t'(BLOCK_BYTES);

  // Trailer of an outbound payload: pad bytes 1, 2, 3, the pad length and the next header
  assign trailer_next_header = job_transport ? captured_next_header : job_next_header;

  always_comb begin
    trailer = '0;
    for (int i = 0; i < 3; i++) begin
      if (i < 32'(job_pad)) trailer[8*i+:8] = 8'(i + 1);
    end
    trailer[8*job_pad+:8] = 8'(job_pad);
    trailer[8*(32'(job_pad)+1)+:8] = trailer_next_header;
    for (int i = 0; i < IV_BYTES; i++) lead[8*i+:8] = job_seq[8*(IV_BYTES-1-i)+:8];
    lead[AES_BLOCK_W-1:IV_BYTES*8] = '0;
  end

  // Outbound GMAC carries the IV at the front of the authenticated text
  assign lead_now = job_valid && block_valid && job_lead && !lead_sent && has_text && !trailer_pending;

  always_comb begin
    prefix_valid = 1'b0;
    prefix_data = block_data;
    prefix_bytes = CountWidth'(prefix_count);
    prefix_last = job_strip <= base + pkt_len_t'(BLOCK_BYTES);
    text_valid = 1'b0;
    text_data = block_data >> (8 * text_low);
    text_bytes = CountWidth'(text_high - text_low);
    text_last = last_text && inbound;
    consume = 1'b0;
    if (trailer_pending) begin
      text_valid = 1'b1;
      text_data  = trailer;
      text_bytes = CountWidth'(job_pad) + CountWidth'(ESP_TRAILER_BYTES);
      text_last  = 1'b1;
    end else if (lead_now) begin
      text_valid = 1'b1;
      text_data  = lead;
      text_bytes = CountWidth'(IV_BYTES);
      text_last  = 1'b0;
    end else if (job_valid && block_valid) begin
      // Hand both parts on in one cycle, so a block is never split across cycles
      consume = (!has_prefix || prefix_ready) && (!has_text || text_ready) &&
          (!block_last || icv_space);
      prefix_valid = has_prefix && consume;
      text_valid = has_text && consume;
    end
  end

  assign block_ready = consume;
  assign job_done = trailer_pending ? text_ready : consume && block_last && !(last_text && !inbound);

  // ICV bytes from the end of the text to the end of the packet
  always_comb begin
    if (job_text_end >= base) begin
      icv_next = icv_held | (block_data >> (8 * (job_text_end - base)));
    end else begin
      icv_next = icv_held | (block_data << (8 * (base - job_text_end)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_sent <= 1'b0;
      trailer_pending <= 1'b0;
      icv_held <= '0;
      captured_next_header <= '0;
    end else begin
      if (job_done) begin
        lead_sent <= 1'b0;
      end else if (lead_now && text_ready) begin
        lead_sent <= 1'b1;
      end
      if (trailer_pending && text_ready) begin
        trailer_pending <= 1'b0;
      end else if (consume && last_text && !inbound) begin
        trailer_pending <= 1'b1;
      end
      if (consume) begin
        icv_held <= block_last ? '0 : icv_next;
      end
      if (consume && pkt_len_t'(job_next_header_offset) >= base &&
          pkt_len_t'(job_next_header_offset) < base + pkt_len_t'(BLOCK_BYTES)) begin
        captured_next_header <= block_data[8*job_next_header_offset[3:0]+:8];
      end
    end
  end

  mcx_fifo #(
      .WIDTH(AES_BLOCK_W),
      .DEPTH(2)
  ) u_icv_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (consume && block_last),
      .in_ready (icv_space),
      .in_data  (icv_next),
      .out_valid(icv_valid),
      .out_ready(icv_ready),
      .out_data (icv),
      .count    (icv_count)
  );

endmodule
