// Cover points of the RCMC interpolator
module lip_rcmc_cov (
    input logic clk,
    input logic rst_n,
    input logic off_start,
    input logic off_end,
    input logic saturated
);

  rcmc_window_off_start: cover property (@(posedge clk) disable iff (!rst_n) off_start);
  rcmc_window_off_end: cover property (@(posedge clk) disable iff (!rst_n) off_end);
  rcmc_shift_saturated: cover property (@(posedge clk) disable iff (!rst_n) saturated);

endmodule

// The eight taps of lane 0 span the tap start and the seven cells after it
bind lip_rcmc lip_rcmc_cov u_rcmc_cov (
    .clk(clk),
    .rst_n(rst_n),
    .off_start(read && address_cell < 0),
    .off_end(read && address_cell + 7 >= $signed(line_cells)),
    .saturated(evt.shift_sat)
);
