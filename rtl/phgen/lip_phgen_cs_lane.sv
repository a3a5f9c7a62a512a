// One chirp scaling phase (Φ1, Φ2 or Φ3, set by PHASE) over the N_r samples
// of each Doppler bin. The exact quadratic recurrence advances one sample per
// beat and loads the next bin's seeds on the last beat of a line, so lines
// follow each other without a gap. Φ2 reloads its second-half seeds at bin
// N_r/2. A beat enters the sincos only with room in the output FIFO.
module lip_phgen_cs_lane
  import lip_pkg::*;
  import lip_phgen_cs_pkg::*;
#(
    parameter int PHASE = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             enable,
    input  log2n_t           log2_nr,
    input  count_t           bin_count,
    input  logic             seed_valid,
    output logic             seed_ready,
    input  seeds_t           seed,
    output logic             finished,
           lip_phasor_if.src phasor
);

  localparam int SINCOS_LAT = 22;
  localparam int FIFO_DEPTH = 1 + SINCOS_LAT + 4;
  localparam int OCC_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    index_t win_idx;
    logic last;
    tag_t tag;
  } ctl_t;

  typedef struct packed {
    ctl_t  ctl;
    cplx_t phasor;
  } beat_t;

  // Recurrence state
  logic loaded;
  count_t sample;
  count_t line_len;
  count_t bin;
  logic [63:0] phase;
  logic [63:0] step;
  logic [63:0] second;
  logic [63:0] phase_high;
  logic [63:0] step_high;
  index_t bin_win_idx;
  logic line_end;
  logic restart;
  logic load;
  logic fire;
  logic pop;
  logic can_enter;
  logic [OCC_W-1:0] occupancy;
  logic [63:0] seed_phase;
  logic [63:0] seed_step;
  logic [63:0] seed_second;

  assign line_len = count_t'(1) << log2_nr;
  assign line_end = sample == line_len - 1'b1;
  assign restart = PHASE == 2 && sample == (line_len >> 1) - 1'b1;
  assign can_enter = occupancy < OCC_W'(FIFO_DEPTH);
  assign fire = enable && loaded && can_enter;
  assign seed_ready = enable && bin != bin_count && (!loaded || (fire && line_end));
  assign load = seed_ready && seed_valid;

  always_comb begin
    unique case (PHASE)
      1: begin
        seed_phase  = seed.phase1;
        seed_step   = seed.step1;
        seed_second = seed.second1;
      end
      2: begin
        seed_phase  = '0;
        seed_step   = seed.step2_low;
        seed_second = seed.second2;
      end
      default: begin
        seed_phase  = seed.phase3;
        seed_step   = seed.step3;
        seed_second = seed.second3;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      loaded <= 1'b0;
      bin <= '0;
      occupancy <= '0;
    end else begin
      if (load) begin
        loaded <= 1'b1;
        bin <= bin + 1'b1;
      end else if (fire && line_end) begin
        loaded <= 1'b0;
      end
      if (fire != pop) occupancy <= pop ? occupancy - 1'b1 : occupancy + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      sample <= '0;
      phase <= seed_phase;
      step <= seed_step;
      second <= seed_second;
      phase_high <= seed.phase2_high;
      step_high <= seed.step2_high;
      bin_win_idx <= seed.win_idx;
    end else if (fire) begin
      sample <= sample + 1'b1;
      if (restart) begin
        phase <= phase_high;
        step  <= step_high;
      end else begin
        phase <= phase + step;
        step  <= step + second;
      end
    end
  end

  // Sincos input
  logic [31:0] phase_q;
  ctl_t ctl_q;
  logic valid_q;
  index_t beat_win_idx;

  always_comb begin
    unique case (PHASE)
      1: beat_win_idx = '0;
      2: beat_win_idx = index_t'(sample) ^ index_t'(line_len >> 1);
      default: beat_win_idx = bin_win_idx;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) valid_q <= 1'b0;
    else valid_q <= fire;
  end

  always_ff @(posedge clk) begin
    phase_q <= phase[63:32];
    ctl_q   <= '{win_idx: beat_win_idx, last: line_end, tag: tag_t'(bin - 1'b1)};
  end

  cplx_t lane_phasor;
  ctl_t ctl_out;
  logic [SINCOS_LAT-1:0] valid_pipe;

  lip_phgen_sincos u_sincos (
      .clk   (clk),
      .phase (phase_q),
      .phasor(lane_phasor)
  );

  lip_delay #(
      .WIDTH ($bits(ctl_t)),
      .LENGTH(SINCOS_LAT)
  ) u_delay (
      .clk(clk),
      .in (ctl_q),
      .out(ctl_out)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[SINCOS_LAT-2:0], valid_q};
  end

  // Output FIFO
  beat_t fifo_in;
  beat_t fifo_out;
  logic out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_in_ready;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fifo_in = '{ctl: ctl_out, phasor: lane_phasor};

  lip_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n && enable),
      .in_valid (valid_pipe[SINCOS_LAT-1]),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(out_valid),
      .out_ready(phasor.ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  assign pop = out_valid && phasor.ready;
  assign phasor.valid = out_valid;
  assign phasor.phasor = {CPLX_W'(0), fifo_out.phasor};
  assign phasor.win_idx = {fifo_out.ctl.win_idx, fifo_out.ctl.win_idx};
  assign phasor.last = fifo_out.ctl.last;
  assign phasor.tag = fifo_out.ctl.tag;

  // The lane is finished when the last beat of the last bin has left
  always_ff @(posedge clk) begin
    if (!rst_n || !enable) finished <= 1'b0;
    else if (pop && fifo_out.ctl.last && bin == bin_count && !loaded && occupancy == OCC_W'(1))
      finished <= 1'b1;
  end

endmodule
