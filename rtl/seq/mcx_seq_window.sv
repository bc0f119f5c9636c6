// Inbound window array and its port

module mcx_seq_window
  import mcx_pkg::*;
  import mcx_seq_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    // Pre-check
    input  logic                                        check_valid,
    output logic                                        check_ready,
    input  slot_t                                       check_slot,
    input  logic                                        check_esn,
    input  logic                    [WINDOW_SIZE_W-1:0] check_window,
    input  logic                    [             31:0] check_seq_low,
    output logic                                        result_valid,
    output seq_t                                        result_seq,
    output logic                                        result_replay,
    // Commit
           mcx_seq_commit_if.server                     commit,
    // Fill
    input  logic                                        fill_valid,
    output logic                                        fill_ready,
    input  slot_t                                       fill_slot,
    input  replay_window_t                              fill_window,
    // Write-back read, answered in the next cycle
    input  logic                                        wb_valid,
    output logic                                        wb_ready,
    input  slot_t                                       wb_slot,
    output replay_window_t                              wb_window,
    output logic                                        count_access
);

  logic update_read;
  slot_t update_read_slot;
  logic update_grant;
  logic update_write;
  slot_t update_write_slot;
  replay_window_t update_write_data;
  logic wb_busy_slot;

  logic fill_go;
  logic check_go;
  logic wb_go;

  // Pre-check wait, in cycles
  localparam int unsigned AgeW = $clog2(PRECHECK_AGE + 1);
  logic [AgeW-1:0] check_age;
  logic check_aged;
  logic check_first;

  logic ram_en;
  logic ram_we;
  slot_t ram_addr;
  replay_window_t ram_wdata;
  replay_window_t ram_rdata;

  // Port order: commit write, commit read, fill, pre-check, write-back. A pre-check that has
  // waited PRECHECK_AGE cycles moves ahead of the commit read and the fill, so a commit flood
  // cannot starve it. It still never passes a commit write, which keeps the ordering rule.
  assign check_aged = check_age == AgeW'(PRECHECK_AGE);
  assign check_first = check_valid && check_aged;
  assign update_grant = !update_write && !check_first;
  assign fill_ready = rst_n && !update_write && !update_read && !check_first;
  assign fill_go = fill_valid && fill_ready;
  assign check_ready = rst_n && !update_write && (check_aged || (!update_read && !fill_go));
  assign check_go = check_valid && check_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_age <= '0;
    end else if (!check_valid || check_go) begin
      check_age <= '0;
    end else if (!check_aged) begin
      check_age <= check_age + 1'b1;
    end
  end

  assign wb_ready = rst_n && !update_write && !update_read && !fill_valid && !check_valid &&
      !wb_busy_slot;
  assign wb_go = wb_valid && wb_ready;

  always_comb begin
    ram_en = 1'b1;
    ram_we = 1'b0;
    ram_addr = wb_slot;
    ram_wdata = update_write_data;
    if (update_write) begin
      ram_we   = 1'b1;
      ram_addr = update_write_slot;
    end else if (check_first) begin
      ram_addr = check_slot;
    end else if (update_read) begin
      ram_addr = update_read_slot;
    end else if (fill_go) begin
      ram_we = 1'b1;
      ram_addr = fill_slot;
      ram_wdata = fill_window;
    end else if (check_go) begin
      ram_addr = check_slot;
    end else if (!wb_go) begin
      ram_en = 1'b0;
    end
  end

  mcx_ram_sp #(
      .DEPTH(SLOTS),
      .WIDTH($bits(replay_window_t))
  ) u_windows (
      .clk(clk),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  mcx_seq_update u_update (
      .clk(clk),
      .rst_n(rst_n),
      .commit(commit),
      .read_request(update_read),
      .read_slot(update_read_slot),
      .read_grant(update_grant),
      .rdata(ram_rdata),
      .write_valid(update_write),
      .write_slot(update_write_slot),
      .write_data(update_write_data),
      .probe_slot(wb_slot),
      .probe_hit(wb_busy_slot)
  );

  mcx_seq_precheck u_precheck (
      .clk(clk),
      .rst_n(rst_n),
      .start(check_go),
      .start_esn(check_esn),
      .start_window(check_window),
      .start_seq_low(check_seq_low),
      .rdata(ram_rdata),
      .result_valid(result_valid),
      .result_seq(result_seq),
      .result_replay(result_replay)
  );

  assign wb_window = ram_rdata;
  assign count_access = ram_en;

endmodule
