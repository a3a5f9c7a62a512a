// lip_phgen with flat ports, for timing the unit alone
module lip_phgen_syn
  import lip_pkg::*;
#(
    parameter int LOG2_N = 10
) (
    input  logic            clk,
    input  logic            rst_n,
    input  pass_ctl_t       pass_ctl,
    output logic            busy,
    input  logic            table_valid,
    output logic            table_ready,
    input  cplx_t           table_data,
    input  logic            table_last,
    input  logic            table_eop,
    input  tag_t            table_tag,
    output logic            chirp_valid,
    input  logic            chirp_ready,
    output cplx_t           chirp_data,
    output logic            chirp_last,
    output logic            chirp_eop,
    output tag_t            chirp_tag,
    output logic            phasor_valid,
    input  logic            phasor_ready,
    output cplx_t     [1:0] phasor_data,
    output index_t    [1:0] phasor_win_idx,
    output logic            phasor_last,
    output tag_t            phasor_tag,
    output logic            shift_valid,
    input  logic            shift_ready,
    output logic     [95:0] shift_start,
    output logic     [63:0] shift_slope,
    output tag_t            shift_tag
);

  lip_pass_if pass_if ();
  lip_stream_if #(.LANES(1)) table_if ();
  lip_stream_if #(.LANES(1)) chirp_if ();
  lip_phasor_if phasor_if ();
  lip_shift_if shift_if ();
  lip_phasor_if cs_phasor1 ();
  lip_phasor_if cs_phasor2 ();
  lip_phasor_if cs_phasor3 ();

  assign pass_if.ctl = pass_ctl;

  assign table_if.valid = table_valid;
  assign table_if.data[0] = table_data;
  assign table_if.last = table_last;
  assign table_if.eop = table_eop;
  assign table_if.tag = table_tag;
  assign table_ready = table_if.ready;

  assign chirp_valid = chirp_if.valid;
  assign chirp_data = chirp_if.data[0];
  assign chirp_last = chirp_if.last;
  assign chirp_eop = chirp_if.eop;
  assign chirp_tag = chirp_if.tag;
  assign chirp_if.ready = chirp_ready;

  assign phasor_valid = phasor_if.valid;
  assign phasor_data = phasor_if.phasor;
  assign phasor_win_idx = phasor_if.win_idx;
  assign phasor_last = phasor_if.last;
  assign phasor_tag = phasor_if.tag;
  assign phasor_if.ready = phasor_ready;

  assign shift_valid = shift_if.valid;
  assign shift_start = shift_if.start;
  assign shift_slope = shift_if.slope;
  assign shift_tag = shift_if.tag;
  assign shift_if.ready = shift_ready;

  lip_phgen #(
      .LOG2_N(LOG2_N)
  ) u_phgen (
      .clk     (clk),
      .rst_n   (rst_n),
      .pass    (pass_if),
      .busy    (busy),
      .table_in(table_if),
      .chirp   (chirp_if),
      .phasor  (phasor_if),
      .shift   (shift_if),
      .phasor1 (cs_phasor1),
      .phasor2 (cs_phasor2),
      .phasor3 (cs_phasor3)
  );

  // The RD build leaves the chirp scaling phasor ports idle
  assign cs_phasor1.ready = 1'b0;
  assign cs_phasor2.ready = 1'b0;
  assign cs_phasor3.ready = 1'b0;

endmodule
