// lip_out on its gate netlist from make synth-rd, for its unit testbench
module lip_out
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    lip_pass_if.unit pass,
    output logic busy,
    lip_stream_if.snk in,
    lip_wr_if.src wr,
    lip_evt_if.out evt
);

  lip_gls_size_check #(
      .NAME  ("lip_out"),
      .LOG2_N(LOG2_N)
  ) u_size_check ();

  lip_out_gates u_gates (
      .clk(clk),
      .rst_n(rst_n),
      .\evt.nonfinite (evt.nonfinite),
      .\evt.out_sat (evt.out_sat),
      .\pass.ctl (pass.ctl),
      .\in.valid (in.valid),
      .\in.data (in.data),
      .\in.last (in.last),
      .\in.eop (in.eop),
      .\in.tag (in.tag),
      .\in.ready (in.ready),
      .busy(busy),
      .\wr.aw_valid (wr.aw_valid),
      .\wr.aw_addr (wr.aw_addr),
      .\wr.aw_len (wr.aw_len),
      .\wr.aw_ready (wr.aw_ready),
      .\wr.w_valid (wr.w_valid),
      .\wr.w_data (wr.w_data),
      .\wr.w_strb (wr.w_strb),
      .\wr.w_last (wr.w_last),
      .\wr.w_ready (wr.w_ready),
      .\wr.b_valid (wr.b_valid),
      .\wr.b_resp (wr.b_resp)
  );

endmodule
