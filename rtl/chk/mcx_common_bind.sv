// Checkers on the common primitives

bind mcx_fifo mcx_fifo_chk #(
    .DEPTH(DEPTH),
    .COUNT_WIDTH(CountWidth)
) u_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count(count)
);

bind mcx_fifo_ram mcx_fifo_chk #(
    .DEPTH(DEPTH),
    .COUNT_WIDTH(CountWidth)
) u_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count(count)
);

// Check output handshakes only, because some users offer a push and withdraw it when the FIFO
// is full
bind mcx_fifo mcx_valid_ready_chk #(
    .WIDTH(WIDTH)
) u_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .ready(out_ready),
    .payload(out_data)
);

bind mcx_fifo_ram mcx_valid_ready_chk #(
    .WIDTH(WIDTH)
) u_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .ready(out_ready),
    .payload(out_data)
);

bind mcx_reg_slice mcx_valid_ready_chk #(
    .WIDTH(WIDTH)
) u_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .ready(out_ready),
    .payload(out_data)
);
