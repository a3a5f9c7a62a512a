// Stream multiplexers between lip_ct, the FFTs, lip_spmul, lip_phgen, lip_rcmc
// and lip_out.
// The pass type is registered here before it fans out to the muxes, which is
// safe because no sample reaches the route within a cycle of a pass start.
// Passes B and D fork the corner-turn stream into the two FFTs and join their
// outputs again, both in lockstep.
module lip_route
  import lip_pkg::*;
(
    input logic clk,
    input logic rst_n,
    lip_pass_if.unit pass,
    lip_stream_if.snk ct_rd,
    lip_stream_if.src ct_wr,
    lip_stream_if.src fft0_in,
    lip_stream_if.snk fft0_out,
    lip_stream_if.src fft1_in,
    lip_stream_if.snk fft1_out,
    lip_stream_if.src spmul_in,
    lip_stream_if.snk spmul_out,
    lip_stream_if.src phgen_table,
    lip_stream_if.snk phgen_chirp,
    lip_stream_if.src rcmc_in,
    lip_stream_if.snk rcmc_out,
    lip_stream_if.src out_in,
    output fft_cfg_t fft0_cfg,
    output fft_cfg_t fft1_cfg
);

  pass_t pass_q;

  // Fork state, one flag per FFT that already took the current beat
  logic fork_active;
  logic [1:0] fork_done;
  logic fork_valid0;
  logic fork_valid1;
  logic fork_ready;

  // Join outputs
  logic join_valid;
  logic join_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_q <= PASS_NONE;
    end else begin
      pass_q <= pass.ctl.pass;
    end
  end

  // FFT configuration per pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fft0_cfg <= '0;
      fft1_cfg <= '0;
    end else begin
      unique case (pass.ctl.pass)
        PASS_R, PASS_A: begin
          fft0_cfg <= '{log2_n: pass.ctl.prm.log2_nr, inverse: 1'b0};
          fft1_cfg <= '{log2_n: pass.ctl.prm.log2_nr, inverse: 1'b1};
        end
        PASS_B: begin
          fft0_cfg <= '{log2_n: pass.ctl.prm.log2_np, inverse: 1'b0};
          fft1_cfg <= '{log2_n: pass.ctl.prm.log2_np, inverse: 1'b0};
        end
        PASS_D: begin
          fft0_cfg <= '{log2_n: pass.ctl.prm.log2_np, inverse: 1'b1};
          fft1_cfg <= '{log2_n: pass.ctl.prm.log2_np, inverse: 1'b1};
        end
        default: begin
          fft0_cfg <= fft0_cfg;
          fft1_cfg <= fft1_cfg;
        end
      endcase
    end
  end

  // Lockstep fork for passes B and D
  assign fork_active = (pass_q == PASS_B) || (pass_q == PASS_D);
  assign fork_valid0 = ct_rd.valid && !fork_done[0];
  assign fork_valid1 = ct_rd.valid && !fork_done[1];
  assign fork_ready  = (fft0_in.ready || fork_done[0]) && (fft1_in.ready || fork_done[1]);

  always_ff @(posedge clk) begin
    if (!rst_n || pass.ctl.start) begin
      fork_done <= '0;
    end else if (fork_active && ct_rd.valid) begin
      if (fork_ready) begin
        fork_done <= '0;
      end else begin
        fork_done[0] <= fork_done[0] || fft0_in.ready;
        fork_done[1] <= fork_done[1] || fft1_in.ready;
      end
    end
  end

  // Lockstep join of the two FFT outputs. join_ready stays outside the mux
  // block below because that block reads it ahead of the pass branches.
  assign join_valid = fft0_out.valid && fft1_out.valid;
  assign join_ready = (pass_q == PASS_B) ? ct_wr.ready : out_in.ready;

  always_comb begin
    // Idle defaults
    ct_rd.ready = 1'b0;
    ct_wr.valid = 1'b0;
    ct_wr.data = '0;
    ct_wr.last = 1'b0;
    ct_wr.eop = 1'b0;
    ct_wr.tag = '0;
    fft0_in.valid = 1'b0;
    fft0_in.data = '0;
    fft0_in.last = 1'b0;
    fft0_in.eop = 1'b0;
    fft0_in.tag = '0;
    fft0_out.ready = 1'b0;
    fft1_in.valid = 1'b0;
    fft1_in.data = '0;
    fft1_in.last = 1'b0;
    fft1_in.eop = 1'b0;
    fft1_in.tag = '0;
    fft1_out.ready = 1'b0;
    spmul_in.valid = 1'b0;
    spmul_in.data = '0;
    spmul_in.last = 1'b0;
    spmul_in.eop = 1'b0;
    spmul_in.tag = '0;
    spmul_out.ready = 1'b0;
    phgen_table.valid = 1'b0;
    phgen_table.data = '0;
    phgen_table.last = 1'b0;
    phgen_table.eop = 1'b0;
    phgen_table.tag = '0;
    phgen_chirp.ready = 1'b0;
    rcmc_in.valid = 1'b0;
    rcmc_in.data = '0;
    rcmc_in.last = 1'b0;
    rcmc_in.eop = 1'b0;
    rcmc_in.tag = '0;
    rcmc_out.ready = 1'b0;
    out_in.valid = 1'b0;
    out_in.data = '0;
    out_in.last = 1'b0;
    out_in.eop = 1'b0;
    out_in.tag = '0;

    unique case (pass_q)
      // Reference: table to phgen, chirp through FFT0 into the store
      PASS_R: begin
        phgen_table.valid = ct_rd.valid;
        phgen_table.data[0] = ct_rd.data[0];
        phgen_table.last = ct_rd.last;
        phgen_table.eop = ct_rd.eop;
        phgen_table.tag = ct_rd.tag;
        ct_rd.ready = phgen_table.ready;

        fft0_in.valid = phgen_chirp.valid;
        fft0_in.data = phgen_chirp.data;
        fft0_in.last = phgen_chirp.last;
        fft0_in.eop = phgen_chirp.eop;
        fft0_in.tag = phgen_chirp.tag;
        phgen_chirp.ready = fft0_in.ready;

        spmul_in.valid = fft0_out.valid;
        spmul_in.data[0] = fft0_out.data[0];
        spmul_in.last = fft0_out.last;
        spmul_in.eop = fft0_out.eop;
        spmul_in.tag = fft0_out.tag;
        fft0_out.ready = spmul_in.ready;
      end

      // Range compression: FFT0, reference multiply, FFT1 inverse
      PASS_A: begin
        fft0_in.valid = ct_rd.valid;
        fft0_in.data[0] = ct_rd.data[0];
        fft0_in.last = ct_rd.last;
        fft0_in.eop = ct_rd.eop;
        fft0_in.tag = ct_rd.tag;
        ct_rd.ready = fft0_in.ready;

        spmul_in.valid = fft0_out.valid;
        spmul_in.data[0] = fft0_out.data[0];
        spmul_in.last = fft0_out.last;
        spmul_in.eop = fft0_out.eop;
        spmul_in.tag = fft0_out.tag;
        fft0_out.ready = spmul_in.ready;

        fft1_in.valid = spmul_out.valid;
        fft1_in.data[0] = spmul_out.data[0];
        fft1_in.last = spmul_out.last;
        fft1_in.eop = spmul_out.eop;
        fft1_in.tag = spmul_out.tag;
        spmul_out.ready = fft1_in.ready;

        ct_wr.valid = fft1_out.valid;
        ct_wr.data[0] = fft1_out.data[0];
        ct_wr.last = fft1_out.last;
        ct_wr.eop = fft1_out.eop;
        ct_wr.tag = fft1_out.tag;
        fft1_out.ready = ct_wr.ready;
      end

      // Window load into the store
      PASS_W: begin
        spmul_in.valid = ct_rd.valid;
        spmul_in.data = ct_rd.data;
        spmul_in.last = ct_rd.last;
        spmul_in.eop = ct_rd.eop;
        spmul_in.tag = ct_rd.tag;
        ct_rd.ready = spmul_in.ready;
      end

      // Azimuth FFT, one line per FFT, back in place
      PASS_B, PASS_D: begin
        fft0_in.valid = fork_valid0;
        fft0_in.data[0] = ct_rd.data[0];
        fft0_in.last = ct_rd.last;
        fft0_in.eop = ct_rd.eop;
        fft0_in.tag = ct_rd.tag;
        fft1_in.valid = fork_valid1;
        fft1_in.data[0] = ct_rd.data[1];
        fft1_in.last = ct_rd.last;
        fft1_in.eop = ct_rd.eop;
        fft1_in.tag = ct_rd.tag;
        ct_rd.ready = fork_ready;

        fft0_out.ready = join_ready && fft1_out.valid;
        fft1_out.ready = join_ready && fft0_out.valid;
        if (pass_q == PASS_B) begin
          ct_wr.valid = join_valid;
          ct_wr.data  = {fft1_out.data[0], fft0_out.data[0]};
          ct_wr.last  = fft0_out.last;
          ct_wr.eop   = fft0_out.eop;
          ct_wr.tag   = fft0_out.tag;
        end else begin
          out_in.valid = join_valid;
          out_in.data  = {fft1_out.data[0], fft0_out.data[0]};
          out_in.last  = fft0_out.last;
          out_in.eop   = fft0_out.eop;
          out_in.tag   = fft0_out.tag;
        end
      end

      // Migration correction and azimuth filter on four-line groups
      PASS_C: begin
        rcmc_in.valid = ct_rd.valid;
        rcmc_in.data = ct_rd.data;
        rcmc_in.last = ct_rd.last;
        rcmc_in.eop = ct_rd.eop;
        rcmc_in.tag = ct_rd.tag;
        ct_rd.ready = rcmc_in.ready;

        spmul_in.valid = rcmc_out.valid;
        spmul_in.data = rcmc_out.data;
        spmul_in.last = rcmc_out.last;
        spmul_in.eop = rcmc_out.eop;
        spmul_in.tag = rcmc_out.tag;
        rcmc_out.ready = spmul_in.ready;

        ct_wr.valid = spmul_out.valid;
        ct_wr.data = spmul_out.data;
        ct_wr.last = spmul_out.last;
        ct_wr.eop = spmul_out.eop;
        ct_wr.tag = spmul_out.tag;
        spmul_out.ready = ct_wr.ready;
      end

      default: begin
      end
    endcase
  end

endmodule
