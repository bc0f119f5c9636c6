// Commit outputs in decision order

module mcx_commit_finish
  import mcx_pkg::*;
  import mcx_commit_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   push_valid,
    output logic                   push_ready,
    input  finish_entry_t          push_entry,
    input  logic                   resp_valid,
    input  logic                   resp_replay,
    output logic                   host_valid,
    input  logic                   host_ready,
    output tag_t                   host_tag,
    output release_info_t          host_info,
           mcx_unpin_if.source     unpin,
           mcx_stat_if.source      stat,
           mcx_page_free_if.source drop_free,
    output logic                   drop_valid,
    output dir_e                   drop_dir,
    output pkt_len_t               drop_length
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  logic head_valid;
  finish_entry_t head;
  // verilator lint_off UNUSEDSIGNAL
  logic [CountWidth-1:0] entries;
  logic answer_valid;
  logic answer_replay;
  logic [CountWidth-1:0] answers;
  logic answer_ready_unused;
  // verilator lint_on UNUSEDSIGNAL
  logic answered;
  logic to_host;
  logic to_drop;
  logic outputs_free;
  logic pop;
  drop_reason_e reason;

  // Decisions in order
  mcx_fifo #(
      .WIDTH($bits(finish_entry_t)),
      .DEPTH(DEPTH)
  ) u_entries (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push_valid),
      .in_ready(push_ready),
      .in_data(push_entry),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data(head),
      .count(entries)
  );

  // Replay answers arrive in request order and cannot be held off, so the queue is as deep as
  // the decision queue that bounds the requests.
  mcx_fifo #(
      .WIDTH(1),
      .DEPTH(DEPTH)
  ) u_answers (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(resp_valid),
      .in_ready(answer_ready_unused),
      .in_data(resp_replay),
      .out_valid(answer_valid),
      .out_ready(pop && head.replay_check),
      .out_data(answer_replay),
      .count(answers)
  );

  // Resolve the head
  assign answered = !head.replay_check || answer_valid;
  assign to_host = head.kind == FINISH_HOST && !(head.replay_check && answer_replay);
  assign to_drop = head.kind == FINISH_DROP || (head.replay_check && answer_replay);
  assign reason = head.kind == FINISH_DROP ? head.drop_reason : DROP_REPLAY;
  assign outputs_free = (!host_valid || host_ready) && (!drop_free.valid || drop_free.ready);
  assign pop = head_valid && answered && outputs_free;

  // Host packet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_valid <= 1'b0;
    end else if (pop && to_host) begin
      host_valid <= 1'b1;
    end else if (host_ready) begin
      host_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pop && to_host) begin
      host_tag  <= head.tag;
      host_info <= head.packet;
    end
  end

  // Page packet of a dropped packet
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_free.valid <= 1'b0;
    end else if (pop && to_drop) begin
      drop_free.valid <= 1'b1;
    end else if (drop_free.ready) begin
      drop_free.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pop && to_drop) begin
      drop_free.head   <= head.packet.head;
      drop_free.tail   <= head.packet.tail;
      drop_free.pages  <= head.packet.pages;
      drop_free.tenant <= head.packet.tenant;
      drop_free.dir    <= head.packet.dir;
    end
  end

  // One counter update per packet, one unpin per pinned packet. A pinned frame that its SA could
  // not protect counts for its tenant only.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.valid  <= 1'b0;
      unpin.valid <= 1'b0;
      drop_valid  <= 1'b0;
    end else begin
      stat.valid  <= pop;
      unpin.valid <= pop && head.pinned;
      drop_valid  <= pop && to_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      stat.update.tenant      <= head.packet.tenant;
      stat.update.dir         <= head.packet.dir;
      stat.update.sa_known    <= head.pinned && head.packet.host_status != HOST_STATUS_EXC_OUTBOUND;
      stat.update.slot        <= head.slot;
      stat.update.sent        <= !to_drop;
      stat.update.drop_reason <= to_drop ? reason : DROP_NONE;
      stat.update.length      <= head.packet.length;
      stat.update.out_length  <= head.packet.out_length;
      unpin.slot              <= head.slot;
      unpin.version           <= head.version;
      drop_dir                <= head.packet.dir;
      drop_length             <= head.packet.length;
    end
  end


endmodule
