// lip_fft on its gate netlist from make synth-rd, for its unit testbench
module lip_fft
  import lip_pkg::*;
  import lip_fft_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input  logic             clk,
    input  logic             rst_n,
    input  fft_cfg_t         cfg,
    input  logic             flush,
    output logic             busy,
           lip_stream_if.snk in,
           lip_stream_if.src out
);

  lip_gls_size_check #(
      .NAME  ("lip_fft"),
      .LOG2_N(LOG2_N)
  ) u_size_check ();

  lip_fft_gates u_gates (
      .clk(clk),
      .rst_n(rst_n),
      .\in.valid (in.valid),
      .\in.data (in.data),
      .\in.last (in.last),
      .\in.eop (in.eop),
      .\in.tag (in.tag),
      .\in.ready (in.ready),
      .\out.valid (out.valid),
      .\out.data (out.data),
      .\out.last (out.last),
      .\out.eop (out.eop),
      .\out.tag (out.tag),
      .\out.ready (out.ready),
      .busy(busy),
      .cfg(cfg),
      .flush(flush)
  );

endmodule
