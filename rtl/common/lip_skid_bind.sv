// Checker on every skid buffer
`ifndef SYNTHESIS
bind lip_skid lip_skid_chk #(
    .WIDTH(WIDTH)
) u_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
`endif
