// lip_route with flat ports for the layout flow
module lip_route_pnr
  import lip_pkg::*;
#(
    parameter int BUILD = BUILD_RD
) (
    input logic clk,
    input logic rst_n,

    // Pass control
    input pass_ctl_t pass_ctl,

    // From lip_ct
    input logic ct_rd_valid,
    output logic ct_rd_ready,
    input cplx_t [1:0] ct_rd_data,
    input logic ct_rd_last,
    input logic ct_rd_eop,
    input tag_t ct_rd_tag,

    // To lip_ct
    output logic ct_wr_valid,
    input logic ct_wr_ready,
    output cplx_t [1:0] ct_wr_data,
    output logic ct_wr_last,
    output logic ct_wr_eop,
    output tag_t ct_wr_tag,

    // FFT0
    output logic fft0_in_valid,
    input logic fft0_in_ready,
    output cplx_t [0:0] fft0_in_data,
    output logic fft0_in_last,
    output logic fft0_in_eop,
    output tag_t fft0_in_tag,

    // FFT0 result
    input logic fft0_out_valid,
    output logic fft0_out_ready,
    input cplx_t [0:0] fft0_out_data,
    input logic fft0_out_last,
    input logic fft0_out_eop,
    input tag_t fft0_out_tag,

    // FFT1
    output logic fft1_in_valid,
    input logic fft1_in_ready,
    output cplx_t [0:0] fft1_in_data,
    output logic fft1_in_last,
    output logic fft1_in_eop,
    output tag_t fft1_in_tag,

    // FFT1 result
    input logic fft1_out_valid,
    output logic fft1_out_ready,
    input cplx_t [0:0] fft1_out_data,
    input logic fft1_out_last,
    input logic fft1_out_eop,
    input tag_t fft1_out_tag,

    // lip_spmul
    output logic spmul_in_valid,
    input logic spmul_in_ready,
    output cplx_t [1:0] spmul_in_data,
    output logic spmul_in_last,
    output logic spmul_in_eop,
    output tag_t spmul_in_tag,

    // lip_spmul result
    input logic spmul_out_valid,
    output logic spmul_out_ready,
    input cplx_t [1:0] spmul_out_data,
    input logic spmul_out_last,
    input logic spmul_out_eop,
    input tag_t spmul_out_tag,

    // lip_spmul lane 2 (CS build)
    output logic spmul_in2_valid,
    input logic spmul_in2_ready,
    output cplx_t [0:0] spmul_in2_data,
    output logic spmul_in2_last,
    output logic spmul_in2_eop,
    output tag_t spmul_in2_tag,
    input logic spmul_out2_valid,
    output logic spmul_out2_ready,
    input cplx_t [0:0] spmul_out2_data,
    input logic spmul_out2_last,
    input logic spmul_out2_eop,
    input tag_t spmul_out2_tag,

    // lip_spmul lane 3 (CS build)
    output logic spmul_in3_valid,
    input logic spmul_in3_ready,
    output cplx_t [0:0] spmul_in3_data,
    output logic spmul_in3_last,
    output logic spmul_in3_eop,
    output tag_t spmul_in3_tag,
    input logic spmul_out3_valid,
    output logic spmul_out3_ready,
    input cplx_t [0:0] spmul_out3_data,
    input logic spmul_out3_last,
    input logic spmul_out3_eop,
    input tag_t spmul_out3_tag,

    // lip_phgen table
    output logic phgen_table_valid,
    input logic phgen_table_ready,
    output cplx_t [0:0] phgen_table_data,
    output logic phgen_table_last,
    output logic phgen_table_eop,
    output tag_t phgen_table_tag,

    // lip_phgen chirp
    input logic phgen_chirp_valid,
    output logic phgen_chirp_ready,
    input cplx_t [0:0] phgen_chirp_data,
    input logic phgen_chirp_last,
    input logic phgen_chirp_eop,
    input tag_t phgen_chirp_tag,

    // lip_rcmc
    output logic rcmc_in_valid,
    input logic rcmc_in_ready,
    output cplx_t [1:0] rcmc_in_data,
    output logic rcmc_in_last,
    output logic rcmc_in_eop,
    output tag_t rcmc_in_tag,
    input logic rcmc_out_valid,
    output logic rcmc_out_ready,
    input cplx_t [1:0] rcmc_out_data,
    input logic rcmc_out_last,
    input logic rcmc_out_eop,
    input tag_t rcmc_out_tag,

    // lip_out
    output logic out_in_valid,
    input logic out_in_ready,
    output cplx_t [1:0] out_in_data,
    output logic out_in_last,
    output logic out_in_eop,
    output tag_t out_in_tag,

    output fft_cfg_t fft0_cfg,
    output fft_cfg_t fft1_cfg
);

  lip_pass_if pass ();
  lip_stream_if #(.LANES(2)) ct_rd ();
  lip_stream_if #(.LANES(2)) ct_wr ();
  lip_stream_if #(.LANES(1)) fft0_in ();
  lip_stream_if #(.LANES(1)) fft0_out ();
  lip_stream_if #(.LANES(1)) fft1_in ();
  lip_stream_if #(.LANES(1)) fft1_out ();
  lip_stream_if #(.LANES(2)) spmul_in ();
  lip_stream_if #(.LANES(2)) spmul_out ();
  lip_stream_if #(.LANES(1)) spmul_in2 ();
  lip_stream_if #(.LANES(1)) spmul_out2 ();
  lip_stream_if #(.LANES(1)) spmul_in3 ();
  lip_stream_if #(.LANES(1)) spmul_out3 ();
  lip_stream_if #(.LANES(1)) phgen_table ();
  lip_stream_if #(.LANES(1)) phgen_chirp ();
  lip_stream_if #(.LANES(2)) rcmc_in ();
  lip_stream_if #(.LANES(2)) rcmc_out ();
  lip_stream_if #(.LANES(2)) out_in ();

  assign pass.ctl = pass_ctl;

  assign ct_rd.valid = ct_rd_valid;
  assign ct_rd.data = ct_rd_data;
  assign ct_rd.last = ct_rd_last;
  assign ct_rd.eop = ct_rd_eop;
  assign ct_rd.tag = ct_rd_tag;
  assign ct_rd_ready = ct_rd.ready;

  assign ct_wr_valid = ct_wr.valid;
  assign ct_wr_data = ct_wr.data;
  assign ct_wr_last = ct_wr.last;
  assign ct_wr_eop = ct_wr.eop;
  assign ct_wr_tag = ct_wr.tag;
  assign ct_wr.ready = ct_wr_ready;

  assign fft0_in_valid = fft0_in.valid;
  assign fft0_in_data = fft0_in.data;
  assign fft0_in_last = fft0_in.last;
  assign fft0_in_eop = fft0_in.eop;
  assign fft0_in_tag = fft0_in.tag;
  assign fft0_in.ready = fft0_in_ready;

  assign fft0_out.valid = fft0_out_valid;
  assign fft0_out.data = fft0_out_data;
  assign fft0_out.last = fft0_out_last;
  assign fft0_out.eop = fft0_out_eop;
  assign fft0_out.tag = fft0_out_tag;
  assign fft0_out_ready = fft0_out.ready;

  assign fft1_in_valid = fft1_in.valid;
  assign fft1_in_data = fft1_in.data;
  assign fft1_in_last = fft1_in.last;
  assign fft1_in_eop = fft1_in.eop;
  assign fft1_in_tag = fft1_in.tag;
  assign fft1_in.ready = fft1_in_ready;

  assign fft1_out.valid = fft1_out_valid;
  assign fft1_out.data = fft1_out_data;
  assign fft1_out.last = fft1_out_last;
  assign fft1_out.eop = fft1_out_eop;
  assign fft1_out.tag = fft1_out_tag;
  assign fft1_out_ready = fft1_out.ready;

  assign spmul_in_valid = spmul_in.valid;
  assign spmul_in_data = spmul_in.data;
  assign spmul_in_last = spmul_in.last;
  assign spmul_in_eop = spmul_in.eop;
  assign spmul_in_tag = spmul_in.tag;
  assign spmul_in.ready = spmul_in_ready;

  assign spmul_out.valid = spmul_out_valid;
  assign spmul_out.data = spmul_out_data;
  assign spmul_out.last = spmul_out_last;
  assign spmul_out.eop = spmul_out_eop;
  assign spmul_out.tag = spmul_out_tag;
  assign spmul_out_ready = spmul_out.ready;

  assign spmul_in2_valid = spmul_in2.valid;
  assign spmul_in2_data = spmul_in2.data;
  assign spmul_in2_last = spmul_in2.last;
  assign spmul_in2_eop = spmul_in2.eop;
  assign spmul_in2_tag = spmul_in2.tag;
  assign spmul_in2.ready = spmul_in2_ready;

  assign spmul_out2.valid = spmul_out2_valid;
  assign spmul_out2.data = spmul_out2_data;
  assign spmul_out2.last = spmul_out2_last;
  assign spmul_out2.eop = spmul_out2_eop;
  assign spmul_out2.tag = spmul_out2_tag;
  assign spmul_out2_ready = spmul_out2.ready;

  assign spmul_in3_valid = spmul_in3.valid;
  assign spmul_in3_data = spmul_in3.data;
  assign spmul_in3_last = spmul_in3.last;
  assign spmul_in3_eop = spmul_in3.eop;
  assign spmul_in3_tag = spmul_in3.tag;
  assign spmul_in3.ready = spmul_in3_ready;

  assign spmul_out3.valid = spmul_out3_valid;
  assign spmul_out3.data = spmul_out3_data;
  assign spmul_out3.last = spmul_out3_last;
  assign spmul_out3.eop = spmul_out3_eop;
  assign spmul_out3.tag = spmul_out3_tag;
  assign spmul_out3_ready = spmul_out3.ready;

  assign phgen_table_valid = phgen_table.valid;
  assign phgen_table_data = phgen_table.data;
  assign phgen_table_last = phgen_table.last;
  assign phgen_table_eop = phgen_table.eop;
  assign phgen_table_tag = phgen_table.tag;
  assign phgen_table.ready = phgen_table_ready;

  assign phgen_chirp.valid = phgen_chirp_valid;
  assign phgen_chirp.data = phgen_chirp_data;
  assign phgen_chirp.last = phgen_chirp_last;
  assign phgen_chirp.eop = phgen_chirp_eop;
  assign phgen_chirp.tag = phgen_chirp_tag;
  assign phgen_chirp_ready = phgen_chirp.ready;

  assign rcmc_in_valid = rcmc_in.valid;
  assign rcmc_in_data = rcmc_in.data;
  assign rcmc_in_last = rcmc_in.last;
  assign rcmc_in_eop = rcmc_in.eop;
  assign rcmc_in_tag = rcmc_in.tag;
  assign rcmc_in.ready = rcmc_in_ready;

  assign rcmc_out.valid = rcmc_out_valid;
  assign rcmc_out.data = rcmc_out_data;
  assign rcmc_out.last = rcmc_out_last;
  assign rcmc_out.eop = rcmc_out_eop;
  assign rcmc_out.tag = rcmc_out_tag;
  assign rcmc_out_ready = rcmc_out.ready;

  assign out_in_valid = out_in.valid;
  assign out_in_data = out_in.data;
  assign out_in_last = out_in.last;
  assign out_in_eop = out_in.eop;
  assign out_in_tag = out_in.tag;
  assign out_in.ready = out_in_ready;

  lip_route #(
      .BUILD(BUILD)
  ) u_route (
      .clk(clk),
      .rst_n(rst_n),
      .pass(pass),
      .ct_rd(ct_rd),
      .ct_wr(ct_wr),
      .fft0_in(fft0_in),
      .fft0_out(fft0_out),
      .fft1_in(fft1_in),
      .fft1_out(fft1_out),
      .spmul_in(spmul_in),
      .spmul_out(spmul_out),
      .spmul_in2(spmul_in2),
      .spmul_out2(spmul_out2),
      .spmul_in3(spmul_in3),
      .spmul_out3(spmul_out3),
      .phgen_table(phgen_table),
      .phgen_chirp(phgen_chirp),
      .rcmc_in(rcmc_in),
      .rcmc_out(rcmc_out),
      .out_in(out_in),
      .fft0_cfg(fft0_cfg),
      .fft1_cfg(fft1_cfg)
  );

endmodule
