// Cover points of the FFT
module lip_fft_cov (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] log2_n,
    input logic       in_fire,
    input logic       in_last,
    input logic       busy,
    input logic       flush
);

  // Size of the last complete input line
  logic [3:0] last_size;

  always_ff @(posedge clk) begin
    if (!rst_n) last_size <= '0;
    else if (in_fire && in_last) last_size <= log2_n;
  end

  fft_16k_after_1k: cover property (@(posedge clk) disable iff (!rst_n)
      in_fire && log2_n == 4'd14 && last_size == 4'd10);
  fft_flush_busy: cover property (@(posedge clk) disable iff (!rst_n) flush && busy);
  fft_reset_busy: cover property (@(posedge clk) !rst_n && busy);

endmodule

bind lip_fft lip_fft_cov u_fft_cov (
    .clk(clk),
    .rst_n(rst_n),
    .log2_n(4'(cfg.log2_n)),
    .in_fire(in.valid && in.ready),
    .in_last(in.last),
    .busy(busy),
    .flush(flush)
);
