// ESP framer

module mcx_esp_frame
  import mcx_pkg::*;
#(
    parameter  int unsigned JOB_DEPTH  = 8,
    localparam int unsigned CountWidth = 5
) (
    input logic clk,
    input logic rst_n,

    // Jobs from dispatch
    input  logic            job_valid,
    output logic            job_ready,
    input  lane_job_t       job,
    output logic      [7:0] queued_blocks,

    // Cipher core
    output logic                       core_job_valid,
    input  logic                       core_job_ready,
    output logic     [ KEY_SLOT_W-1:0] core_job_slot,
    output logic                       core_job_encrypt,
    output logic                       core_job_gmac,
    output logic                       core_job_chacha,
    output logic     [           95:0] core_job_nonce,
    output logic     [AES_BLOCK_W-1:0] core_job_aad,
    output logic     [ CountWidth-1:0] core_job_aad_bytes,
    output pkt_len_t                   core_job_text_bytes,
    output logic                       core_in_valid,
    input  logic                       core_in_ready,
    output logic     [AES_BLOCK_W-1:0] core_in_block,
    output logic     [ CountWidth-1:0] core_in_bytes,
    output logic                       core_in_last,
    input  logic                       core_out_valid,
    output logic                       core_out_ready,
    input  logic     [AES_BLOCK_W-1:0] core_out_block,
    input  logic     [ CountWidth-1:0] core_out_bytes,
    input  logic                       core_out_last,
    input  logic                       core_tag_valid,
    output logic                       core_tag_ready,
    input  logic     [AES_BLOCK_W-1:0] core_tag,

    // Packet buffer
    mcx_link_if.walker      link,
    mcx_cell_rd_if.reader   rd,
    mcx_cell_wr_if.source   wr,
    mcx_lane_done_if.source lane_done
);

  localparam int unsigned JOB_W = $clog2(JOB_DEPTH);
  localparam int unsigned BLOCK_BYTES = AES_BLOCK_W / 8;
  localparam int unsigned BLOCK_INDEX_W = PKT_LEN_W - 4;
  localparam int unsigned TEMPLATE_CHUNK_W = $clog2(HDR_TEMPLATE_BYTES / BLOCK_BYTES);
  localparam int unsigned PREFIX_DEPTH = 4;
  localparam int unsigned TRAILER_DEPTH = 4;

  typedef struct packed {
    lane_job_t  job;
    logic       hold;
    logic       lead;
    logic [1:0] pad;
    pkt_len_t   strip;
    pkt_len_t   text_start;
    pkt_len_t   text_end;
    pkt_len_t   text_bytes;
    pkt_len_t   payload_bytes;
    pkt_len_t   body_end;
  } entry_t;

  typedef enum logic [1:0] {
    FEED_PREFIX,
    FEED_TEMPLATE,
    FEED_TEXT
  } feed_state_e;

  typedef struct packed {
    logic       valid;
    logic [7:0] value;
  } history_t;

  // Job table with one pointer per stage
  // Flops, because five stages read the table in the same cycle
  entry_t [JOB_DEPTH-1:0] table_entry;
  entry_t new_entry;

  logic [JOB_W:0] in_pointer;
  logic [JOB_W:0] walk_pointer;
  logic [JOB_W:0] align_pointer;
  logic [JOB_W:0] feed_pointer;
  logic [JOB_W:0] run_pointer;
  logic [JOB_W:0] write_pointer;
  logic table_full;
  logic job_fire;
  // Each stage reads only its own fields of the table
  // verilator lint_off UNUSEDSIGNAL
  entry_t walk_entry;
  entry_t align_entry;
  entry_t feed_entry;
  entry_t run_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic walk_take;
  logic align_done;
  logic feed_done;
  logic run_done;
  logic write_done;
  logic [15:0] queued;
  logic [15:0] queued_add;
  logic [15:0] queued_sub;

  // Reader to aligner
  logic block_valid;
  logic block_ready;
  logic [AES_BLOCK_W-1:0] block_data;
  logic [BLOCK_INDEX_W-1:0] block_index;
  logic block_last;
  logic write_page_valid;
  logic write_page_ready;
  page_t write_page;
  logic write_page_last;

  // Aligner outputs
  logic prefix_in_valid;
  logic prefix_in_ready;
  logic [AES_BLOCK_W-1:0] prefix_in_data;
  logic [CountWidth-1:0] prefix_in_bytes;
  logic prefix_in_last;
  logic prefix_valid;
  logic prefix_ready;
  logic [AES_BLOCK_W-1:0] prefix_data;
  logic [CountWidth-1:0] prefix_bytes;
  logic prefix_last;
  logic text_valid;
  logic text_ready;
  logic [AES_BLOCK_W-1:0] text_data;
  logic [CountWidth-1:0] text_bytes;
  logic text_last;
  logic icv_valid;
  logic icv_ready;
  logic [AES_BLOCK_W-1:0] icv;
  logic [AES_BLOCK_W-1:0] core_in_data;

  // FIFO occupancy, unused
  // verilator lint_off UNUSEDSIGNAL
  logic [2:0] prefix_fifo_count;
  logic [2:0] trailer_fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  // Output feed
  feed_state_e feed_state;
  logic [TEMPLATE_CHUNK_W-1:0] template_chunk;
  logic text_first;
  logic out_valid;
  logic out_ready;
  logic [AES_BLOCK_W-1:0] out_data;
  logic [CountWidth-1:0] out_bytes;
  logic out_last;
  logic [AES_BLOCK_W-1:0] plain;
  logic [AES_BLOCK_W-1:0] tag_bytes;
  history_t [2:0] history;
  history_t [2:0] history_next;
  logic trailer_push;
  logic trailer_space;
  logic trailer_pad_ok;
  logic [7:0] pad_length;
  logic [7:0] trailer_next_header;
  logic trailer_valid;
  logic trailer_ready;
  logic trailer_pad_ok_q;
  logic [7:0] trailer_next_header_q;
  logic [7:0] trailer_pad_length_q;
  logic packed_valid;
  logic packed_ready;
  logic [AES_BLOCK_W-1:0] packed_data;
  logic [CountWidth-1:0] packed_bytes;
  logic packed_last;

  // Reverse the byte order between the frame, first byte low, and the core, first byte high
  function automatic logic [AES_BLOCK_W-1:0] swap_bytes(input logic [AES_BLOCK_W-1:0] value);
    logic [AES_BLOCK_W-1:0] result;
    for (int i = 0; i < BLOCK_BYTES; i++) result[8*i+:8] = value[AES_BLOCK_W-8-8*i+:8];
    return result;
  endfunction

  // Derive the text bounds and output lengths once, at acceptance
  always_comb begin
    pkt_len_t payload;
    payload = job.length - pkt_len_t'(job.payload_offset);
    new_entry = '0;
    new_entry.job = job;
    new_entry.lead = job.gmac && job.dir == DIR_OUT;
    new_entry.strip = pkt_len_t'(job.strip_offset);
    new_entry.hold = job.dir == DIR_IN || job.mode == MODE_TRANSPORT || job.udp_csum_v6;
    if (job.dir == DIR_OUT) begin
      new_entry.pad = 2'd2 - payload[1:0];
      new_entry.text_start = pkt_len_t'(job.payload_offset);
      new_entry.text_end = job.length;
      new_entry.payload_bytes = payload + pkt_len_t'(new_entry.pad) +
          pkt_len_t'(ESP_TRAILER_BYTES) + (job.gmac ? pkt_len_t'(IV_BYTES) : '0);
      new_entry.text_bytes = new_entry.payload_bytes;
    end else begin
      new_entry.text_start = pkt_len_t'(job.payload_offset) -
          (job.gmac ? pkt_len_t'(IV_BYTES) : '0);
      new_entry.text_end = job.length - pkt_len_t'(ICV_BYTES);
      new_entry.text_bytes = new_entry.text_end - new_entry.text_start;
      new_entry.payload_bytes = new_entry.text_end - pkt_len_t'(job.payload_offset);
    end
    new_entry.body_end = new_entry.strip + pkt_len_t'(job.hdr_len) + new_entry.payload_bytes;
  end

  assign table_full = in_pointer == {~write_pointer[JOB_W], write_pointer[JOB_W-1:0]};
  assign job_ready  = rst_n && !table_full && core_job_ready;
  assign job_fire   = job_valid && job_ready;

  always_ff @(posedge clk) begin
    for (int e = 0; e < JOB_DEPTH; e++) begin
      if (job_fire && in_pointer[JOB_W-1:0] == JOB_W'(e)) table_entry[e] <= new_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_pointer <= '0;
      walk_pointer <= '0;
      align_pointer <= '0;
      feed_pointer <= '0;
      run_pointer <= '0;
      write_pointer <= '0;
      queued <= '0;
    end else begin
      if (job_fire) in_pointer <= in_pointer + 1'b1;
      if (walk_take) walk_pointer <= walk_pointer + 1'b1;
      if (align_done) align_pointer <= align_pointer + 1'b1;
      if (feed_done) feed_pointer <= feed_pointer + 1'b1;
      if (run_done) run_pointer <= run_pointer + 1'b1;
      if (write_done) write_pointer <= write_pointer + 1'b1;
      queued <= queued + queued_add - queued_sub;
    end
  end

  // Count a job's blocks from acceptance until the reader has handed them on, because the lane
  // can take the next job while the text of this one is still in the core
  always_comb begin
    queued_add = job_fire ? 16'(job.length + pkt_len_t'(15)) >> 4 : '0;
    queued_sub = 16'(block_valid && block_ready);
  end

  assign queued_blocks = queued > 16'd255 ? 8'd255 : queued[7:0];
  assign walk_entry = table_entry[walk_pointer[JOB_W-1:0]];
  assign align_entry = table_entry[align_pointer[JOB_W-1:0]];
  assign feed_entry = table_entry[feed_pointer[JOB_W-1:0]];
  assign run_entry = table_entry[run_pointer[JOB_W-1:0]];

  // Start the keystream at acceptance
  assign core_job_valid = job_valid && rst_n && !table_full;
  assign core_job_slot = job.key_slot;
  assign core_job_encrypt = job.dir == DIR_OUT;
  assign core_job_gmac = job.gmac;
  assign core_job_chacha = job.chacha;
  assign core_job_nonce = job.nonce;
  assign core_job_aad = job.esn ? {job.spi, job.seq, 32'h0} : {job.spi, job.seq[31:0], 64'h0};
  assign core_job_aad_bytes = CountWidth'(job.esn ? 12 : 8);
  assign core_job_text_bytes = new_entry.text_bytes;

  mcx_esp_reader u_reader (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_valid       (walk_pointer != in_pointer),
      .job_head        (walk_entry.job.head),
      .job_pages       (walk_entry.job.pages),
      .job_length      (walk_entry.job.length),
      .job_take        (walk_take),
      .link            (link),
      .rd              (rd),
      .write_page_valid(write_page_valid),
      .write_page_ready(write_page_ready),
      .write_page      (write_page),
      .write_page_last (write_page_last),
      .block_valid     (block_valid),
      .block_ready     (block_ready),
      .block_data      (block_data),
      .block_index     (block_index),
      .block_last      (block_last)
  );

  mcx_esp_align u_align (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .job_valid             (align_pointer != in_pointer),
      .job_dir               (align_entry.job.dir),
      .job_transport         (align_entry.job.mode == MODE_TRANSPORT),
      .job_lead              (align_entry.lead),
      .job_strip             (align_entry.strip),
      .job_text_start        (align_entry.text_start),
      .job_text_end          (align_entry.text_end),
      .job_next_header_offset(align_entry.job.next_header_offset),
      .job_next_header       (align_entry.job.next_header),
      .job_pad               (align_entry.pad),
      .job_seq               (align_entry.job.seq),
      .job_done              (align_done),
      .block_valid           (block_valid),
      .block_ready           (block_ready),
      .block_data            (block_data),
      .block_index           (block_index),
      .block_last            (block_last),
      .prefix_valid          (prefix_in_valid),
      .prefix_ready          (prefix_in_ready),
      .prefix_data           (prefix_in_data),
      .prefix_bytes          (prefix_in_bytes),
      .prefix_last           (prefix_in_last),
      .text_valid            (text_valid),
      .text_ready            (text_ready),
      .text_data             (text_data),
      .text_bytes            (text_bytes),
      .text_last             (text_last),
      .icv_valid             (icv_valid),
      .icv_ready             (icv_ready),
      .icv                   (icv)
  );

  mcx_fifo #(
      .WIDTH(AES_BLOCK_W + CountWidth + 1),
      .DEPTH(PREFIX_DEPTH)
  ) u_prefix_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (prefix_in_valid),
      .in_ready (prefix_in_ready),
      .in_data  ({prefix_in_data, prefix_in_bytes, prefix_in_last}),
      .out_valid(prefix_valid),
      .out_ready(prefix_ready),
      .out_data ({prefix_data, prefix_bytes, prefix_last}),
      .count    (prefix_fifo_count)
  );

  // Pack the text into whole blocks for the core
  mcx_esp_packer u_text_packer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (text_valid),
      .in_ready (text_ready),
      .in_data  (text_data),
      .in_bytes (text_bytes),
      .in_last  (text_last),
      .out_valid(core_in_valid),
      .out_ready(core_in_ready),
      .out_data (core_in_data),
      .out_bytes(core_in_bytes),
      .out_last (core_in_last)
  );

  assign core_in_block = swap_bytes(core_in_data);

  // Feed the output: prefix, header template, then the text; the writer places the ICV
  assign plain = swap_bytes(core_out_block);
  assign tag_bytes = swap_bytes(core_tag);

  always_comb begin
    pkt_len_t template_end;
    out_valid = 1'b0;
    out_data = prefix_data;
    out_bytes = prefix_bytes;
    out_last = 1'b0;
    prefix_ready = 1'b0;
    core_out_ready = 1'b0;
    trailer_push = 1'b0;
    feed_done = 1'b0;
    template_end = pkt_len_t'({template_chunk, 4'b0000}) + pkt_len_t'(BLOCK_BYTES);
    if (feed_pointer != in_pointer) begin
      unique case (feed_state)
        FEED_PREFIX: begin
          out_valid = prefix_valid;
          prefix_ready = out_ready;
        end
        FEED_TEMPLATE: begin
          out_valid = 1'b1;
          out_data = AES_BLOCK_W'(feed_entry.job.hdr_template >> (AES_BLOCK_W * template_chunk));
          out_bytes = template_end > pkt_len_t'(feed_entry.job.hdr_len) ?
              CountWidth'(pkt_len_t'(feed_entry.job.hdr_len) - (template_end - pkt_len_t'(BLOCK_BYTES))) :
              CountWidth'(BLOCK_BYTES);
        end
        FEED_TEXT: begin
          out_valid = core_out_valid;
          out_data  = plain;
          out_bytes = core_out_bytes;
          out_last  = core_out_last;
          // Inbound GMAC text starts with the IV, which is not written back
          if (text_first && feed_entry.job.gmac && feed_entry.job.dir == DIR_IN) begin
            out_data  = plain >> (8 * IV_BYTES);
            out_bytes = core_out_bytes - CountWidth'(IV_BYTES);
          end
          // The trailer checks leave with the last block
          if (core_out_last && !trailer_space) out_valid = 1'b0;
          core_out_ready = out_ready && (!core_out_last || trailer_space);
          trailer_push = core_out_valid && core_out_ready && core_out_last;
          feed_done = trailer_push;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feed_state <= FEED_PREFIX;
      template_chunk <= '0;
      text_first <= 1'b1;
    end else begin
      unique case (feed_state)
        FEED_PREFIX: begin
          if (prefix_valid && prefix_ready && prefix_last) begin
            feed_state <= feed_entry.job.hdr_len != '0 ? FEED_TEMPLATE : FEED_TEXT;
          end
          template_chunk <= '0;
          text_first <= 1'b1;
        end
        FEED_TEMPLATE: begin
          if (out_ready && feed_pointer != in_pointer) begin
            template_chunk <= template_chunk + 1'b1;
            if (pkt_len_t'({template_chunk, 4'b0000}) + pkt_len_t'(BLOCK_BYTES) >=
                pkt_len_t'(feed_entry.job.hdr_len)) begin
              feed_state <= FEED_TEXT;
            end
          end
        end
        FEED_TEXT: begin
          if (core_out_valid && core_out_ready) begin
            text_first <= 1'b0;
            if (core_out_last) feed_state <= FEED_PREFIX;
          end
        end
        default: feed_state <= FEED_PREFIX;
      endcase
    end
  end

  // Track the last three plaintext bytes and whether each ends a run 1, 2, 3 and so on
  always_comb begin
    history_t [BLOCK_BYTES-1:0] run;
    history_t previous;
    previous = history[0];
    for (int i = 0; i < BLOCK_BYTES; i++) begin
      run[i].value = plain[8*i+:8];
      run[i].valid = plain[8*i+:8] == 8'd1 ||
          (previous.valid && plain[8*i+:8] == previous.value + 8'd1);
      if (i < int'(core_out_bytes)) previous = run[i];
    end
    for (int k = 0; k < 3; k++) begin
      history_next[k] = history[0];
      for (int j = 0; j < BLOCK_BYTES; j++) begin
        if (int'(core_out_bytes) - 1 - k == j) history_next[k] = run[j];
      end
      for (int h = 0; h < 3; h++) begin
        if (k - int'(core_out_bytes) == h) history_next[k] = history[h];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history <= '0;
    end else if (feed_done) begin
      history <= '0;
    end else if (core_out_valid && core_out_ready) begin
      history <= history_next;
    end
  end

  // Trailer checks, from the bytes as they stand after the last block
  assign pad_length = history_next[1].value;
  assign trailer_next_header = history_next[0].value;
  assign trailer_pad_ok = feed_entry.job.dir == DIR_OUT ||
      ((pad_length == '0 || (history_next[2].valid && history_next[2].value == pad_length)) &&
       pkt_len_t'(pad_length) + pkt_len_t'(ESP_TRAILER_BYTES) <= feed_entry.payload_bytes &&
       (feed_entry.job.mode == MODE_TRANSPORT || trailer_next_header == 8'd4 ||
        trailer_next_header == 8'd41));

  mcx_fifo #(
      .WIDTH(1 + 8 + 8),
      .DEPTH(TRAILER_DEPTH)
  ) u_trailer_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (trailer_push),
      .in_ready (trailer_space),
      .in_data  ({trailer_pad_ok, trailer_next_header, pad_length}),
      .out_valid(trailer_valid),
      .out_ready(trailer_ready),
      .out_data ({trailer_pad_ok_q, trailer_next_header_q, trailer_pad_length_q}),
      .count    (trailer_fifo_count)
  );

  mcx_esp_packer u_out_packer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid),
      .in_ready (out_ready),
      .in_data  (out_data),
      .in_bytes (out_bytes),
      .in_last  (out_last),
      .out_valid(packed_valid),
      .out_ready(packed_ready),
      .out_data (packed_data),
      .out_bytes(packed_bytes),
      .out_last (packed_last)
  );

  mcx_esp_writer u_writer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .job_valid             (run_pointer != in_pointer),
      .job_tag               (run_entry.job.tag),
      .job_hold              (run_entry.hold),
      .job_dir               (run_entry.job.dir),
      .job_mode              (run_entry.job.mode),
      .job_inner_l3          (run_entry.job.inner_l3),
      .job_length            (run_entry.job.length),
      .job_strip             (run_entry.strip[7:0]),
      .job_body_end          (run_entry.body_end),
      .job_next_header_offset(run_entry.job.next_header_offset[7:0]),
      .job_next_header       (run_entry.job.next_header),
      .job_ip_len_offset     (run_entry.job.ip_len_offset[7:0]),
      .job_ip_csum_offset    (run_entry.job.ip_csum_offset[7:0]),
      .job_udp_offset        (run_entry.job.udp_offset[7:0]),
      .job_udp_csum_v6       (run_entry.job.udp_csum_v6),
      .job_csum_seed         (run_entry.job.csum_seed),
      .run_done              (run_done),
      .job_done              (write_done),
      .block_valid           (packed_valid),
      .block_ready           (packed_ready),
      .block_data            (packed_data),
      .block_bytes           (packed_bytes),
      .block_last            (packed_last),
      .trailer_valid         (trailer_valid),
      .trailer_ready         (trailer_ready),
      .trailer_pad_ok        (trailer_pad_ok_q),
      .trailer_next_header   (trailer_next_header_q),
      .trailer_pad_length    (trailer_pad_length_q),
      .tag_valid             (core_tag_valid),
      .tag_ready             (core_tag_ready),
      .tag_value             (tag_bytes),
      .icv_valid             (icv_valid),
      .icv_ready             (icv_ready),
      .icv                   (icv),
      .page_valid            (write_page_valid),
      .page_ready            (write_page_ready),
      .page                  (write_page),
      .page_last             (write_page_last),
      .wr                    (wr),
      .lane_done             (lane_done)
  );

endmodule
