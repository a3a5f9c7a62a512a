// lip_phgen with flat ports, for the layout flow and synth-phgen
module lip_phgen_pnr
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    // Pass control
    input pass_ctl_t pass_ctl,

    // Window table
    input logic table_in_valid,
    output logic table_in_ready,
    input cplx_t [0:0] table_in_data,
    input logic table_in_last,
    input logic table_in_eop,
    input tag_t table_in_tag,

    // Chirp
    output logic chirp_valid,
    input logic chirp_ready,
    output cplx_t [0:0] chirp_data,
    output logic chirp_last,
    output logic chirp_eop,
    output tag_t chirp_tag,

    // Phasors
    output logic phasor_valid,
    input logic phasor_ready,
    output cplx_t [1:0] phasor_phasor,
    output index_t [1:0] phasor_win_idx,
    output logic phasor_last,
    output tag_t phasor_tag,

    // RCMC shift words
    output logic shift_valid,
    input logic shift_ready,
    output logic [95:0] shift_start,
    output logic [63:0] shift_slope,
    output tag_t shift_tag,

    output logic busy
);

  lip_pass_if pass ();
  lip_stream_if #(.LANES(1)) table_in ();
  lip_stream_if #(.LANES(1)) chirp ();
  lip_phasor_if phasor ();
  lip_shift_if shift ();
  lip_phasor_if cs_phasor1 ();
  lip_phasor_if cs_phasor2 ();
  lip_phasor_if cs_phasor3 ();

  assign pass.ctl = pass_ctl;

  assign table_in.valid = table_in_valid;
  assign table_in.data = table_in_data;
  assign table_in.last = table_in_last;
  assign table_in.eop = table_in_eop;
  assign table_in.tag = table_in_tag;
  assign table_in_ready = table_in.ready;

  assign chirp_valid = chirp.valid;
  assign chirp_data = chirp.data;
  assign chirp_last = chirp.last;
  assign chirp_eop = chirp.eop;
  assign chirp_tag = chirp.tag;
  assign chirp.ready = chirp_ready;

  assign phasor_valid = phasor.valid;
  assign phasor_phasor = phasor.phasor;
  assign phasor_win_idx = phasor.win_idx;
  assign phasor_last = phasor.last;
  assign phasor_tag = phasor.tag;
  assign phasor.ready = phasor_ready;

  assign shift_valid = shift.valid;
  assign shift_start = shift.start;
  assign shift_slope = shift.slope;
  assign shift_tag = shift.tag;
  assign shift.ready = shift_ready;

  lip_phgen #(
      .LOG2_N(LOG2_N)
  ) u_phgen (
      .clk(clk),
      .rst_n(rst_n),
      .pass(pass),
      .busy(busy),
      .table_in(table_in),
      .chirp(chirp),
      .phasor(phasor),
      .shift(shift),
      .phasor1(cs_phasor1),
      .phasor2(cs_phasor2),
      .phasor3(cs_phasor3)
  );

  // The RD build leaves the chirp scaling phasor ports idle
  assign cs_phasor1.ready = 1'b0;
  assign cs_phasor2.ready = 1'b0;
  assign cs_phasor3.ready = 1'b0;

endmodule
