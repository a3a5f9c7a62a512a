// One multiply lane of the RD lip_spmul, the one that zeroes its pass A output
module lip_spmul_rd_lane_pnr
  import lip_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic enable,
    input logic use_phasor,

    // Samples
    input logic in_valid,
    output logic in_ready,
    input cplx_t in_data,
    input logic in_last,
    input logic in_eop,
    input tag_t in_tag,

    // Phasors
    input logic phasor_valid,
    output logic phasor_ready,
    input cplx_t phasor,
    input logic phasor_last,
    input tag_t phasor_tag,

    // Spectrum store
    input cplx_t store_word,

    // Products
    output logic out_valid,
    input logic out_ready,
    output cplx_t out_data,
    output logic out_last,
    output logic out_eop,
    output tag_t out_tag
);

  lip_spmul_lane #(
      .WINDOW(1'b1),
      .PHASOR_ONLY(1'b1)
  ) u_lane (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .enable(enable),
      .use_phasor(use_phasor),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .in_last(in_last),
      .in_eop(in_eop),
      .in_tag(in_tag),
      .phasor_valid(phasor_valid),
      .phasor_ready(phasor_ready),
      .phasor(phasor),
      .phasor_last(phasor_last),
      .phasor_tag(phasor_tag),
      .store_word(store_word),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .out_last(out_last),
      .out_eop(out_eop),
      .out_tag(out_tag)
  );

endmodule
