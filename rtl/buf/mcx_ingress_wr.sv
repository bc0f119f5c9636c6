// Ingress frame writer

module mcx_ingress_wr
  import mcx_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
           mcx_axis_if.sink        beat_in,
           mcx_parse_if.sink       parse_in,
           mcx_alloc_if.requester  alloc,
           mcx_link_if.writer      link_wr,
           mcx_cell_wr_if.source   cell_wr,
           mcx_page_free_if.source drop_free,
           mcx_stored_if.source    stored,
    // Frames that never become packets
    output logic                   drop_valid,
    output ingress_reason_e        drop_reason,
    output tenant_t                drop_tenant,
    output dir_e                   drop_dir
);

  localparam int unsigned CELL_FIFO_DEPTH = 8;
  localparam int unsigned REQUEST_FIFO_DEPTH = 8;
  localparam int unsigned PAGE_FIFO_DEPTH = 4;
  localparam int unsigned FRAME_FIFO_DEPTH = 4;
  localparam int unsigned MAX_BEATS = MAX_FRAME_BYTES / BEAT_BYTES;
  localparam int unsigned BEAT_INDEX_W = $clog2(MAX_BEATS + 1);
  localparam int unsigned ESP_GROWTH = 100;
  localparam int unsigned FramesWidth = $clog2(CELL_FIFO_DEPTH + FRAME_FIFO_DEPTH + 2);

  // One cell, or an empty marker that closes a truncated frame
  typedef struct packed {
    logic              empty;
    logic              second;
    logic              last;
    logic [CELL_W-1:0] data;
  } cell_entry_t;

  // Page work queued by the beat stage
  typedef struct packed {
    logic          new_page;
    logic          skip;
    logic          last;
    logic          extra;
    logic          malformed;
    pkt_len_t      length;
    ingress_user_t user;
  } request_t;

  typedef struct packed {
    logic  ok;
    page_t page;
  } page_entry_t;

  // Frame as chained, waiting for its parse result
  typedef struct packed {
    logic                    denied;
    logic                    malformed;
    page_t                   head;
    page_t                   tail;
    logic [PAGE_COUNT_W-1:0] pages;
    pkt_len_t                length;
    ingress_user_t           user;
  } frame_t;

  ingress_user_t beat_user;
  logic beat_take;
  logic close_open;
  logic in_frame;
  logic oversize;
  logic [BEAT_INDEX_W-1:0] beat_index;
  logic [DATA_W-1:0] low_half;
  pkt_len_t byte_count;
  pkt_len_t length_now;
  ingress_user_t frame_user;
  logic start_beat;
  logic data_beat;
  logic [PKT_LEN_W:0] grown;

  cell_entry_t cell_in;
  logic cell_push;
  logic cell_room;
  cell_entry_t cell_head;
  logic cell_valid;
  logic cell_pop;

  request_t request_in;
  logic request_push;
  logic request_room;
  request_t request;
  logic request_valid;
  logic request_pop;

  page_entry_t page_in;
  logic page_push;
  logic page_room;
  page_entry_t page_head;
  logic page_valid;
  logic page_pop;

  frame_t frame_in;
  logic frame_push;
  logic frame_room;
  frame_t frame_head;
  logic frame_valid;
  logic frame_pop;

  // Beat stage
  assign beat_user = ingress_user_t'(beat_in.tuser);
  assign close_open = beat_in.tvalid && in_frame && beat_user.sof;
  assign beat_in.tready = rst_n && cell_room && request_room && !close_open;
  assign beat_take = beat_in.tvalid && beat_in.tready;
  assign start_beat = beat_take && beat_user.sof;
  assign data_beat = beat_take && (in_frame || beat_user.sof);
  assign length_now = (beat_user.sof ? '0 : byte_count) + (beat_in.tlast ? pkt_len_t'($countones(
      beat_in.tkeep
  )) : pkt_len_t'(BEAT_BYTES));
  assign grown = {1'b0, length_now} + (PKT_LEN_W + 1)'(ESP_GROWTH);

  always_comb begin
    ingress_user_t user;
    logic over;

    user = start_beat ? beat_user : frame_user;
    over = !start_beat && (oversize || beat_index == BEAT_INDEX_W'(MAX_BEATS));

    // Pack two beats into a cell
    cell_in = '0;
    cell_push = 1'b0;
    if (close_open) begin
      cell_in.empty = !beat_index[0];
      cell_in.last = 1'b1;
      cell_in.second = beat_index[1];
      cell_in.data = {{DATA_W{1'b0}}, low_half};
      cell_push = cell_room && request_room;
    end else if (data_beat) begin
      cell_in.second = start_beat ? 1'b0 : beat_index[1];
      cell_in.last = beat_in.tlast;
      cell_in.data = (!start_beat && beat_index[0])
          ? {beat_in.tdata, low_half} : {{DATA_W{1'b0}}, beat_in.tdata};
      cell_push = beat_in.tlast || (!start_beat && beat_index[0]);
    end

    // One request per page start or frame end
    request_in = '0;
    request_push = 1'b0;
    request_in.user = user;
    if (close_open) begin
      request_in.last = 1'b1;
      request_in.malformed = 1'b1;
      request_in.length = byte_count;
      request_in.user = frame_user;
      request_push = cell_room && request_room;
    end else if (data_beat) begin
      request_in.new_page = start_beat || beat_index[1:0] == '0;
      request_in.skip = over;
      request_in.last = beat_in.tlast;
      request_in.malformed = over;
      request_in.length = length_now;
      request_in.extra = beat_in.tlast && user.dir == DIR_OUT && user.policy == POLICY_APPLY
          && pages_for_bytes(grown) > pages_for_bytes({1'b0, length_now});
      request_push = request_in.new_page || beat_in.tlast;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame   <= 1'b0;
      oversize   <= 1'b0;
      beat_index <= '0;
      byte_count <= '0;
      frame_user <= '0;
    end else if (close_open && cell_push) begin
      in_frame <= 1'b0;
    end else if (data_beat) begin
      in_frame <= !beat_in.tlast;
      if (start_beat) begin
        frame_user <= beat_user;
        oversize   <= 1'b0;
        beat_index <= BEAT_INDEX_W'(1);
        byte_count <= pkt_len_t'(BEAT_BYTES);
      end else begin
        oversize   <= oversize || beat_index == BEAT_INDEX_W'(MAX_BEATS);
        beat_index <= beat_index + 1'b1;
        byte_count <= oversize ? byte_count : length_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_beat && !beat_in.tlast && (start_beat || !beat_index[0])) begin
      low_half <= beat_in.tdata;
    end
  end

  // Occupancy counts are not needed here
  /* verilator lint_off PINCONNECTEMPTY */
  mcx_fifo #(
      .WIDTH($bits(cell_entry_t)),
      .DEPTH(CELL_FIFO_DEPTH)
  ) u_cells (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cell_push),
      .in_ready(cell_room),
      .in_data(cell_in),
      .out_valid(cell_valid),
      .out_ready(cell_pop),
      .out_data(cell_head),
      .count()
  );

  mcx_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(REQUEST_FIFO_DEPTH)
  ) u_requests (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(request_push),
      .in_ready(request_room),
      .in_data(request_in),
      .out_valid(request_valid),
      .out_ready(request_pop),
      .out_data(request),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Page stage
  logic page_done;
  logic extra_done;
  logic frame_denied;
  logic frame_has_page;
  page_t frame_head_page;
  page_t frame_tail_page;
  logic [PAGE_COUNT_W-1:0] frame_pages;
  logic link_pending;
  page_t link_from;
  page_t link_to;
  logic link_done;
  logic in_page;
  logic in_extra;
  logic skip_page;
  logic step_now;
  logic page_now;
  logic extra_now;
  logic new_link;
  logic denied_now;
  logic has_page_now;
  page_t head_now;
  page_t tail_now;
  logic [PAGE_COUNT_W-1:0] pages_now;
  logic page_left;
  logic extra_left;
  logic end_now;

  assign link_done = link_pending && link_wr.wr_ready;
  assign in_page = request_valid && request.new_page && !page_done;
  assign in_extra = request_valid && request.extra && !extra_done && !in_page;
  assign skip_page = request.skip || frame_denied;

  // One page a cycle, none while a link write is outstanding
  assign alloc.req = !link_pending
      && ((in_page && page_room && !skip_page) || (in_extra && !frame_denied));
  assign alloc.tenant = request.user.tenant;
  assign alloc.dir = request.user.dir;

  assign step_now = (in_page && page_room && (skip_page || alloc.grant || alloc.deny))
      || (in_extra && (frame_denied || alloc.grant || alloc.deny));
  assign page_now = in_page && step_now;
  assign extra_now = in_extra && step_now;
  assign new_link = alloc.grant && frame_has_page;

  // Frame chain as it stands after this cycle
  assign denied_now = frame_denied || (page_now && skip_page) || alloc.deny;
  assign has_page_now = frame_has_page || alloc.grant;
  assign head_now = frame_has_page ? frame_head_page : alloc.page;
  assign tail_now = alloc.grant ? alloc.page : frame_tail_page;
  assign pages_now = frame_pages + PAGE_COUNT_W'(alloc.grant);

  // The frame record leaves once every link of its chain is written
  assign page_left = in_page && !page_now;
  assign extra_left = request.extra && !extra_done && !extra_now && !denied_now;
  assign end_now = request_valid && request.last && !page_left && !extra_left && !link_pending
      && !new_link && frame_room;
  assign request_pop = request_valid && (request.last ? end_now : !page_left);

  assign page_push = page_now;
  assign page_in.ok = alloc.grant;
  assign page_in.page = alloc.page;

  assign frame_push = end_now;
  always_comb begin
    frame_in.denied = denied_now;
    frame_in.malformed = request.malformed;
    frame_in.head = head_now;
    frame_in.tail = tail_now;
    frame_in.pages = pages_now;
    frame_in.length = request.length;
    frame_in.user = request.user;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      page_done <= 1'b0;
      extra_done <= 1'b0;
      frame_denied <= 1'b0;
      frame_has_page <= 1'b0;
      frame_pages <= '0;
      link_pending <= 1'b0;
    end else begin
      if (request_pop) begin
        page_done  <= 1'b0;
        extra_done <= 1'b0;
      end else begin
        page_done  <= page_done || page_now;
        extra_done <= extra_done || extra_now;
      end

      if (end_now) begin
        frame_denied <= 1'b0;
        frame_has_page <= 1'b0;
        frame_pages <= '0;
      end else if (step_now) begin
        frame_denied <= denied_now;
        frame_has_page <= has_page_now;
        frame_pages <= pages_now;
      end

      if (new_link) begin
        link_pending <= 1'b1;
      end else if (link_done) begin
        link_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_now) begin
      frame_head_page <= head_now;
      frame_tail_page <= tail_now;
    end
    if (new_link) begin
      link_from <= frame_tail_page;
      link_to   <= alloc.page;
    end
  end

  assign link_wr.wr_valid = link_pending;
  assign link_wr.wr_page  = link_from;
  assign link_wr.wr_next  = link_to;

  /* verilator lint_off PINCONNECTEMPTY */
  mcx_fifo #(
      .WIDTH($bits(page_entry_t)),
      .DEPTH(PAGE_FIFO_DEPTH)
  ) u_pages (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(page_push),
      .in_ready(page_room),
      .in_data(page_in),
      .out_valid(page_valid),
      .out_ready(page_pop),
      .out_data(page_head),
      .count()
  );

  mcx_fifo #(
      .WIDTH($bits(frame_t)),
      .DEPTH(FRAME_FIFO_DEPTH)
  ) u_frames (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(frame_push),
      .in_ready(frame_room),
      .in_data(frame_in),
      .out_valid(frame_valid),
      .out_ready(frame_pop),
      .out_data(frame_head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Cell stage
  logic cell_ok;
  page_t cell_page;
  logic cell_first;
  logic cell_write;
  logic cell_drop;
  logic [FramesWidth-1:0] frames_written;
  logic frame_written;
  logic frame_taken;

  assign cell_first = !cell_head.empty && !cell_head.second;
  assign cell_write = cell_valid && !cell_head.empty
      && (cell_first ? page_valid && page_head.ok : cell_ok);
  assign cell_drop = cell_valid
      && (cell_head.empty || (cell_first ? page_valid && !page_head.ok : !cell_ok));

  assign cell_wr.valid = cell_write;
  assign cell_wr.page = cell_first ? page_head.page : cell_page;
  assign cell_wr.cell_sel = cell_head.second;
  assign cell_wr.data = cell_head.data;

  assign cell_pop = cell_drop || (cell_write && cell_wr.ready);
  assign page_pop = cell_pop && cell_first;
  assign frame_written = cell_pop && cell_head.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_ok <= 1'b0;
    end else if (page_pop) begin
      cell_ok <= page_head.ok;
    end
  end

  always_ff @(posedge clk) begin
    if (page_pop) begin
      cell_page <= page_head.page;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames_written <= '0;
    end else begin
      frames_written <= frames_written + FramesWidth'(frame_written) - FramesWidth'(frame_taken);
    end
  end

  // Completion stage
  ingress_reason_e reason;
  logic complete;
  logic keep;
  logic release_pages;
  logic stored_room;
  logic drop_room;
  stored_pkt_t packet;

  always_comb begin
    if (parse_in.result.reason != INGRESS_OK) begin
      reason = parse_in.result.reason;
    end else if (frame_head.malformed) begin
      reason = INGRESS_MALFORMED;
    end else if (frame_head.denied) begin
      reason = INGRESS_BUF_FULL;
    end else begin
      reason = INGRESS_OK;
    end
  end

  assign complete = frame_valid && frames_written != '0 && parse_in.valid;
  assign keep = reason == INGRESS_OK;
  assign release_pages = !keep && frame_head.pages != '0;
  assign frame_taken = complete && (keep ? stored_room : (release_pages ? drop_room : 1'b1));
  assign frame_pop = frame_taken;
  assign parse_in.ready = frame_taken;

  always_comb begin
    packet.head = frame_head.head;
    packet.tail = frame_head.tail;
    packet.pages = frame_head.pages;
    packet.length = frame_head.length;
    packet.dir = frame_head.user.dir;
    packet.tenant = frame_head.user.tenant;
    packet.sa = frame_head.user.sa;
    packet.sa_valid = frame_head.user.sa_valid;
    packet.policy = frame_head.user.policy;
  end

  mcx_reg_slice #(
      .WIDTH($bits(stored_pkt_t) + $bits(parse_result_t))
  ) u_stored (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(complete && keep),
      .in_ready(stored_room),
      .in_data({packet, parse_in.result}),
      .out_valid(stored.valid),
      .out_ready(stored.ready),
      .out_data({stored.pkt, stored.result})
  );

  mcx_reg_slice #(
      .WIDTH(2 * PAGE_W + PAGE_COUNT_W + TENANT_W + 1)
  ) u_drop (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(complete && release_pages),
      .in_ready(drop_room),
      .in_data({
        frame_head.head,
        frame_head.tail,
        frame_head.pages,
        frame_head.user.tenant,
        frame_head.user.dir
      }),
      .out_valid(drop_free.valid),
      .out_ready(drop_free.ready),
      .out_data({drop_free.head, drop_free.tail, drop_free.pages, drop_free.tenant, drop_free.dir})
  );

  // Drop report
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_valid <= 1'b0;
    end else begin
      drop_valid <= frame_taken && !keep;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_taken && !keep) begin
      drop_reason <= reason;
      drop_tenant <= frame_head.user.tenant;
      drop_dir <= frame_head.user.dir;
    end
  end

endmodule
