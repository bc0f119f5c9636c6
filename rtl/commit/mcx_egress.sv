// Egress stream port

module mcx_egress
  import mcx_pkg::*;
  import mcx_commit_pkg::*;
#(
    parameter bit HOST = 1'b0,
    parameter int unsigned QUEUE_DEPTH = 8,
    parameter int unsigned READ_SLOTS = 8,
    parameter int unsigned PREFILL_CELLS = 4,
    localparam int unsigned USER_W = HOST ? HOST_OUT_USER_W : NET_OUT_USER_W
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
           mcx_release_if.sink                      release_in,
           mcx_cell_rd_if.reader                    cell_rd,
           mcx_link_if.walker                       link,
           mcx_page_free_if.source                  page_free,
    output logic                   [    DATA_W-1:0] tdata,
    output logic                   [BEAT_BYTES-1:0] tkeep,
    output logic                                    tlast,
    output logic                   [    USER_W-1:0] tuser,
    output logic                                    tvalid,
    input  logic                                    tready
);

  localparam int unsigned CELL_COUNT_W = PAGE_COUNT_W + 1;
  localparam int unsigned BEAT_COUNT_W = PAGE_COUNT_W + 2;
  localparam int unsigned SlotCountWidth = $clog2(READ_SLOTS + 1);
  localparam int unsigned LaneSlots = 2 ** LANE_W;

  typedef struct packed {
    release_info_t packet;
    logic          cut_through;
  } out_packet_t;

  logic running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Released packets

  egress_entry_t arriving;
  logic pick_valid;
  egress_entry_t pick;
  logic pick_take;

  always_comb begin
    arriving.tag = release_in.tag;
    arriving.packet.gen = release_in.gen;
    arriving.packet.head = release_in.head;
    arriving.packet.tail = release_in.tail;
    arriving.packet.pages = release_in.pages;
    arriving.packet.length = release_in.length;
    arriving.packet.out_length = release_in.out_length;
    arriving.packet.tenant = release_in.tenant;
    arriving.packet.dir = release_in.dir;
    arriving.packet.sa = release_in.sa;
    arriving.packet.sa_valid = release_in.sa_valid;
    arriving.packet.host_status = release_in.host_status;
    arriving.packet.lane = release_in.lane;
    arriving.fully_written = release_in.fully_written;
  end

  mcx_egress_queue #(
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .in_valid(release_in.valid),
      .in_ready(release_in.ready),
      .in_entry(arriving),
      .written_valid(release_in.written_valid),
      .written_tag(release_in.written_tag),
      .pick_valid(pick_valid),
      .pick_entry(pick),
      .pick_take(pick_take)
  );

  // ---------------------------------------------------------------------------------------------
  // Fetch: walk the chain and request cells, one packet at a time

  logic fetch_valid;
  egress_entry_t fetch;
  logic [CELL_COUNT_W-1:0] fetch_cells;
  logic [CELL_COUNT_W-1:0] fetch_asked;
  logic [CELL_COUNT_W-1:0] fetch_written;
  logic fetch_second;
  logic fetch_fully_written;
  logic lane_match;
  tag_t [LaneSlots-1:0] lane_tag;
  logic [LaneSlots-1:0][PAGE_COUNT_W:0] lane_cells;
  logic ask_valid;
  logic ask_ready;
  logic ask;
  logic pick_lane_match;
  logic pick_written;
  logic early_want;
  logic early_ask;
  logic rd_valid;
  page_t rd_page;
  logic rd_cell;
  logic fetch_last_ask;
  logic fetch_free;
  logic packets_ready;
  logic page_valid;
  page_t page_current;
  logic page_pop;
  logic [2:0] pages_held;
  // The walk asks for a link only with room for its answer
  // verilator lint_off UNUSEDSIGNAL
  logic pages_space;
  // verilator lint_on UNUSEDSIGNAL
  logic walk_waiting;
  page_t walk_page;
  logic [PAGE_COUNT_W-1:0] walk_found;
  logic [PAGE_COUNT_W-1:0] walk_needed;

  // Cells already written: all of them, or what the lane reports for this tag
  assign fetch_fully_written = fetch.fully_written ||
      (release_in.written_valid && release_in.written_tag == fetch.tag);
  // Pad the lane reports to every lane number, so an unused number reads no cells
  always_comb begin
    lane_tag   = '0;
    lane_cells = '0;
    for (int l = 0; l < LANES; l++) begin
      lane_tag[l]   = release_in.lane_tag[l];
      lane_cells[l] = release_in.lane_cells[l];
    end
  end

  assign lane_match = lane_tag[fetch.packet.lane] == fetch.tag;
  assign fetch_written = fetch_fully_written ? fetch_cells :
      lane_match ? CELL_COUNT_W'(lane_cells[fetch.packet.lane]) : '0;

  assign ask_valid = fetch_valid && page_valid && fetch_asked < fetch_written;
  assign ask = ask_valid && ask_ready;

  // Ask for the first cell of a packet picked while fetch is idle in the pick cycle, from its
  // head page, which saves the cycle through the fetch register. A packet of one cell takes the
  // normal path, because its only ask would also pop the page FIFO that its head enters now.
  assign pick_lane_match = lane_tag[pick.packet.lane] == pick.tag;
  assign pick_written = pick.fully_written ||
      (pick_lane_match && lane_cells[pick.packet.lane] != '0);
  assign early_want = pick_take && !fetch_valid && pick_written &&
      pick.packet.out_length > pkt_len_t'(CELL_BYTES);
  assign early_ask = early_want && ask_ready;

  // Cell requests from fetch, or the first one from the pick
  assign rd_valid = ask_valid || early_want;
  assign rd_page = fetch_valid ? page_current : pick.packet.head;
  assign rd_cell = fetch_valid && fetch_second;

  assign fetch_last_ask = ask && fetch_asked + 1'b1 == fetch_cells;
  assign fetch_free = !fetch_valid || fetch_last_ask;
  assign pick_take = pick_valid && fetch_free && packets_ready;
  assign page_pop = ask && (fetch_second || fetch_last_ask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
    end else if (pick_take) begin
      fetch_valid <= 1'b1;
    end else if (fetch_last_ask) begin
      fetch_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) begin
      fetch <= pick;
      fetch_cells <= CELL_COUNT_W'((PKT_LEN_W + 1)'(pick.packet.out_length) +
                                   (PKT_LEN_W + 1)'(CELL_BYTES - 1) >> $clog2(
          CELL_BYTES
      ));
      fetch_asked <= CELL_COUNT_W'(early_ask);
      fetch_second <= early_ask;
    end else begin
      if (release_in.written_valid && release_in.written_tag == fetch.tag) begin
        fetch.fully_written <= 1'b1;
      end
      if (ask) begin
        fetch_asked  <= fetch_asked + 1'b1;
        fetch_second <= !fetch_second;
      end
    end
  end

  // Pages of the current packet, found by chasing links a few pages ahead
  mcx_fifo #(
      .WIDTH(PAGE_W),
      .DEPTH(4)
  ) u_pages (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pick_take || link.rd_resp_valid),
      .in_ready(pages_space),
      .in_data(pick_take ? pick.packet.head : link.rd_next),
      .out_valid(page_valid),
      .out_ready(page_pop),
      .out_data(page_current),
      .count(pages_held)
  );

  // One link read at a time, issued only with room for its answer
  assign link.rd_valid = fetch_valid && !walk_waiting && walk_found < walk_needed &&
      pages_held < 3'd4;
  assign link.rd_page = walk_page;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_waiting <= 1'b0;
    end else if (link.rd_valid && link.rd_ready) begin
      walk_waiting <= 1'b1;
    end else if (link.rd_resp_valid) begin
      walk_waiting <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) begin
      walk_page <= pick.packet.head;
      walk_found <= PAGE_COUNT_W'(1);
      walk_needed <= PAGE_COUNT_W'((PKT_LEN_W + 1)'(pick.packet.out_length) +
                                   (PKT_LEN_W + 1)'(PAGE_BYTES - 1) >> $clog2(
          PAGE_BYTES
      ));
    end else if (link.rd_resp_valid) begin
      walk_page  <= link.rd_next;
      walk_found <= walk_found + 1'b1;
    end
  end

  // Tell commit the packet has started
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_in.started <= 1'b0;
    end else begin
      release_in.started <= pick_take;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) begin
      release_in.started_tag <= pick.tag;
      release_in.started_gen <= pick.packet.gen;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Cells through the crossbar

  logic cell_valid;
  logic cell_ready;
  logic [CELL_W-1:0] cell_data;
  logic [SlotCountWidth-1:0] cells_ready;

  mcx_egress_rd #(
      .READ_SLOTS(READ_SLOTS)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(rd_valid),
      .req_ready(ask_ready),
      .req_page(rd_page),
      .req_cell(rd_cell),
      .cell_valid(cell_valid),
      .cell_ready(cell_ready),
      .cell_data(cell_data),
      .cells_ready(cells_ready),
      .cell_rd(cell_rd)
  );

  // ---------------------------------------------------------------------------------------------
  // Output: cells to beats

  logic out_valid;
  out_packet_t out;
  logic out_pop;
  logic [BEAT_COUNT_W-1:0] beat_index;
  logic [BEAT_COUNT_W-1:0] beat_total;
  logic [CELL_COUNT_W-1:0] out_cells;
  logic beat_last;
  logic beat_high;
  logic beat_go;
  logic beat_start_ok;
  logic beat_load;
  logic free_busy;
  logic [$clog2(BEAT_BYTES)-1:0] tail_bytes;
  // verilator lint_off UNUSEDSIGNAL
  logic [2:0] packets_count;
  // verilator lint_on UNUSEDSIGNAL

  mcx_fifo #(
      .WIDTH($bits(out_packet_t)),
      .DEPTH(4)
  ) u_packets (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pick_take),
      .in_ready(packets_ready),
      .in_data({pick.packet, !pick.fully_written}),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data(out),
      .count(packets_count)
  );

  assign beat_total = BEAT_COUNT_W'((PKT_LEN_W + 1)'(out.packet.out_length) +
                                    (PKT_LEN_W + 1)'(BEAT_BYTES - 1) >> $clog2(
      BEAT_BYTES
  ));
  assign out_cells = CELL_COUNT_W'((PKT_LEN_W + 1)'(out.packet.out_length) +
                                   (PKT_LEN_W + 1)'(CELL_BYTES - 1) >> $clog2(
      CELL_BYTES
  ));
  assign beat_last = beat_index + 1'b1 == beat_total;
  assign beat_high = beat_index[0];
  assign tail_bytes = out.packet.out_length[$clog2(BEAT_BYTES)-1:0];

  // A stored packet starts only with a few cells in hand, so its beats leave back to back
  assign beat_start_ok = beat_index != '0 || out.cut_through ||
      SlotCountWidth'(cells_ready) >= (out_cells < CELL_COUNT_W'(PREFILL_CELLS) ?
      SlotCountWidth'(out_cells) : SlotCountWidth'(PREFILL_CELLS));
  assign beat_load = !tvalid || tready;
  assign beat_go = out_valid && cell_valid && beat_start_ok && beat_load &&
      !(beat_last && free_busy);
  assign cell_ready = beat_go && (beat_high || beat_last);
  assign out_pop = beat_go && beat_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_index <= '0;
      tvalid <= 1'b0;
    end else begin
      if (beat_go) begin
        beat_index <= beat_last ? '0 : beat_index + 1'b1;
      end
      if (beat_load) begin
        tvalid <= beat_go;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_go) begin
      tdata <= beat_high ? cell_data[CELL_W-1:DATA_W] : cell_data[DATA_W-1:0];
      tlast <= beat_last;
      tkeep <= beat_last && tail_bytes != '0 ? ~({BEAT_BYTES{1'b1}} << tail_bytes) :
          {BEAT_BYTES{1'b1}};
    end
  end

  // Sideband on every beat, start of frame on the first
  if (HOST) begin : g_host_user
    host_out_user_t user;

    always_ff @(posedge clk) begin
      if (beat_go) begin
        user.sof <= beat_index == '0;
        user.tenant <= out.packet.tenant;
        user.sa <= out.packet.host_status == HOST_STATUS_DECRYPTED ? out.packet.sa : '0;
        user.sa_valid <= out.packet.host_status == HOST_STATUS_DECRYPTED && out.packet.sa_valid;
        user.status <= out.packet.host_status;
      end
    end

    assign tuser = user;
  end else begin : g_net_user
    net_out_user_t user;

    always_ff @(posedge clk) begin
      if (beat_go) begin
        user.sof <= beat_index == '0;
        user.tenant <= out.packet.tenant;
      end
    end

    assign tuser = user;
  end

  // Bytes sent, counted when the last beat is taken
  dir_e beat_dir;
  pkt_len_t beat_length;

  always_ff @(posedge clk) begin
    if (beat_go) begin
      beat_dir <= out.packet.dir;
      beat_length <= out.packet.length;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_in.sent_valid <= 1'b0;
    end else begin
      release_in.sent_valid <= tvalid && tready && tlast;
    end
  end

  always_ff @(posedge clk) begin
    if (tvalid && tready && tlast) begin
      release_in.sent_dir <= beat_dir;
      release_in.sent_length <= beat_length;
    end
  end

  // Free the chain once its last cell has left the crossbar
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      page_free.valid <= 1'b0;
    end else if (out_pop) begin
      page_free.valid <= 1'b1;
    end else if (page_free.ready) begin
      page_free.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_pop) begin
      page_free.head <= out.packet.head;
      page_free.tail <= out.packet.tail;
      page_free.pages <= out.packet.pages;
      page_free.tenant <= out.packet.tenant;
      page_free.dir <= out.packet.dir;
    end
  end

  assign free_busy = page_free.valid && !page_free.ready;

endmodule
