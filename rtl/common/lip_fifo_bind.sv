// Checker on every FIFO
`ifndef SYNTHESIS
bind lip_fifo lip_fifo_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .USE_RAM(USE_RAM),
    .COUNT_W(COUNT_W)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
`endif
