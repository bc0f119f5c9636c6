// Context cache memory error events
module mcx_cache_event
  import mcx_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fill read that ended in an error
    input  logic    fill_valid,
    input  sa_t     fill_sa,
    input  tenant_t fill_tenant,
    output logic    fill_free,

    // Write-back answered with an error, held until taken
    input  logic    wb_valid,
    output logic    wb_ready,
    input  sa_t     wb_sa,
    input  tenant_t wb_tenant,

    mcx_event_if.source events
);

  logic fill_held;
  sa_t fill_held_sa;
  tenant_t fill_held_tenant;
  logic load;
  logic pick_wb;
  logic wb_turn;
  event_t next_event;

  assign fill_free = !fill_held;

  // Hold a fill error until the output takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_held <= 1'b0;
    end else if (fill_valid) begin
      fill_held <= 1'b1;
    end else if (load && !pick_wb) begin
      fill_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) begin
      fill_held_sa <= fill_sa;
      fill_held_tenant <= fill_tenant;
    end
  end

  // Alternate between the two when both wait
  assign load = (fill_held || wb_valid) && (!events.valid || events.ready);
  assign pick_wb = wb_valid && (!fill_held || wb_turn);
  assign wb_ready = load && pick_wb;

  always_comb begin
    next_event = '0;
    next_event.kind = EVT_MEM_ERROR;
    next_event.sa = pick_wb ? wb_sa : fill_held_sa;
    next_event.tenant = pick_wb ? wb_tenant : fill_held_tenant;
    next_event.access = pick_wb ? MEM_ACCESS_WRITE_BACK : MEM_ACCESS_FILL;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.valid <= 1'b0;
      wb_turn <= 1'b0;
    end else begin
      if (load) begin
        events.valid <= 1'b1;
        wb_turn <= !pick_wb;
      end else if (events.ready) begin
        events.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      events.evt <= next_event;
    end
  end

endmodule
