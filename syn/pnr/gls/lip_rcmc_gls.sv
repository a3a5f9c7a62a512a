// lip_rcmc on its gate netlist from make synth-rd, for its unit testbench
module lip_rcmc
  import lip_pkg::*;
  import lip_interp_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input  logic             clk,
    input  logic             rst_n,
           lip_pass_if.unit  pass,
    output logic             busy,
           lip_stream_if.snk in,
           lip_stream_if.src out,
           lip_shift_if.snk  shift,
           lip_evt_if.rcmc   evt
);

  lip_gls_size_check #(
      .NAME  ("lip_rcmc"),
      .LOG2_N(LOG2_N)
  ) u_size_check ();

  lip_rcmc_gates u_gates (
      .clk(clk),
      .rst_n(rst_n),
      .\evt.shift_sat (evt.shift_sat),
      .\pass.ctl (pass.ctl),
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
      .\shift.valid (shift.valid),
      .\shift.start (shift.start),
      .\shift.slope (shift.slope),
      .\shift.tag (shift.tag),
      .\shift.ready (shift.ready),
      .busy(busy)
  );

endmodule
