// Checkers of lip_fft
`ifndef SYNTHESIS
bind lip_fft lip_fft_chk #(
    .LOG2_N(LOG2_N)
) u_fft_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .clear         (clear),
    .cfg           (cfg),
    .busy          (busy),
    .in_valid      (in.valid),
    .in_ready      (in.ready),
    .in_last       (in.last),
    .in_eop        (in.eop),
    .in_tag        (in.tag),
    .in_data       (in.data[0]),
    .out_valid     (out.valid),
    .out_ready     (out.ready),
    .out_last      (out.last),
    .out_eop       (out.eop),
    .out_tag       (out.tag),
    .out_data      (out.data[0]),
    .emit          (emit),
    .emit_eop      (emit && beat_in.eop),
    .out_fifo_ready(fifo_ready),
    .record_push   (fire && in_line_end),
    .record_ready  (record_ready)
);

bind lip_fft_rdbuf lip_fft_rdbuf_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_rdbuf_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .flush(flush),
    .take (take),
    .land (land),
    .count(count)
);

bind lip_fft_reorder lip_fft_reorder_chk u_reorder_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .en        (en),
    .write     (write),
    .read_bank (read_bank),
    .write_bank(write_bank)
);
`endif
