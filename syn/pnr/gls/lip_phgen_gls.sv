// lip_phgen on its gate netlist from make synth-rd or synth-cs, for its unit testbench
module lip_phgen
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX,
    parameter int BUILD  = BUILD_RD
) (
    input  logic             clk,
    input  logic             rst_n,
           lip_pass_if.unit  pass,
    output logic             busy,
           lip_stream_if.snk table_in,
           lip_stream_if.src chirp,
           lip_phasor_if.src phasor,
           lip_shift_if.src  shift,
           lip_phasor_if.src phasor1,
           lip_phasor_if.src phasor2,
           lip_phasor_if.src phasor3
);

  lip_gls_size_check #(
      .NAME  ("lip_phgen"),
      .LOG2_N(LOG2_N)
  ) u_size_check ();
  if (BUILD != `GLS_UNIT_BUILD) begin : g_build
    $fatal(1, "lip_phgen netlist is of build %0d, not %0d", `GLS_UNIT_BUILD, BUILD);
  end

  lip_phgen_gates u_gates (
      .clk(clk),
      .rst_n(rst_n),
      .\pass.ctl (pass.ctl),
      .\shift.valid (shift.valid),
      .\shift.start (shift.start),
      .\shift.slope (shift.slope),
      .\shift.tag (shift.tag),
      .\shift.ready (shift.ready),
      .busy(busy),
      .\phasor.valid (phasor.valid),
      .\phasor.phasor (phasor.phasor),
      .\phasor.win_idx (phasor.win_idx),
      .\phasor.last (phasor.last),
      .\phasor.tag (phasor.tag),
      .\phasor.ready (phasor.ready),
      .\phasor1.valid (phasor1.valid),
      .\phasor1.phasor (phasor1.phasor),
      .\phasor1.win_idx (phasor1.win_idx),
      .\phasor1.last (phasor1.last),
      .\phasor1.tag (phasor1.tag),
      .\phasor1.ready (phasor1.ready),
      .\phasor2.valid (phasor2.valid),
      .\phasor2.phasor (phasor2.phasor),
      .\phasor2.win_idx (phasor2.win_idx),
      .\phasor2.last (phasor2.last),
      .\phasor2.tag (phasor2.tag),
      .\phasor2.ready (phasor2.ready),
      .\phasor3.valid (phasor3.valid),
      .\phasor3.phasor (phasor3.phasor),
      .\phasor3.win_idx (phasor3.win_idx),
      .\phasor3.last (phasor3.last),
      .\phasor3.tag (phasor3.tag),
      .\phasor3.ready (phasor3.ready),
      .\table_in.valid (table_in.valid),
      .\table_in.data (table_in.data),
      .\table_in.last (table_in.last),
      .\table_in.eop (table_in.eop),
      .\table_in.tag (table_in.tag),
      .\table_in.ready (table_in.ready),
      .\chirp.valid (chirp.valid),
      .\chirp.data (chirp.data),
      .\chirp.last (chirp.last),
      .\chirp.eop (chirp.eop),
      .\chirp.tag (chirp.tag),
      .\chirp.ready (chirp.ready)
  );

endmodule
