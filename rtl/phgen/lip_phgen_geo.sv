// Geometry engine for one Doppler bin. It registers the bin number and the
// geometry words in the cycle after start, finds the bin's frequency and
// window entry, then x, D = sqrt(1-x), 1-D = x/(1+D) and 1/D-1 = (1-D)/D with
// restoring digit recurrences, and the start values and slopes of the filter
// phase and the RCMC shift. One shared multiplier and one recurrence step per
// cycle take 214 cycles from start to done.
module lip_phgen_geo
  import lip_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          start,
    input  index_t        bin,
    input  log2n_t        log2_np,
    input  logic   [31:0] beta,
    input  logic   [31:0] dc_frac,
    input  logic   [ 7:0] dc_ambig,
    input  logic   [63:0] phase0,
    input  logic   [63:0] phase1,
    input  logic   [63:0] cell0,
    output logic          done,
    output index_t        win_idx,
    output logic   [63:0] phase_start,
    output logic   [63:0] phase_slope,
    output logic   [95:0] shift_start,
    output logic   [63:0] shift_slope,
    output logic   [63:0] x_out,
    output logic   [64:0] root_out
);

  localparam int MUL_LAT = 3;
  localparam int MUL_A_W = 65;
  localparam int MUL_B_W = 64;
  localparam int MUL_PROD_W = 128;
  localparam int ROOT_STEPS = 65;
  localparam int QUOT_STEPS = 64;
  localparam int REM_W = 68;
  localparam int REM_HALF_W = REM_W / 2;
  localparam int NU_W = 24;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_LOAD,
    ST_BIN,
    ST_BETA,
    ST_SQUARE,
    ST_ROOT,
    ST_ONE_MINUS,
    ST_SHIFT,
    ST_OUTPUT,
    ST_DONE
  } state_t;

  state_t state;
  logic [6:0] step;

  // Job and bin words, taken in the cycle after start
  index_t bin_q;
  log2n_t log2_np_q;
  logic [31:0] beta_q;
  logic [31:0] dc_frac_q;
  logic [7:0] dc_ambig_q;
  logic [63:0] phase0_q;
  logic [63:0] phase1_q;
  logic [63:0] cell0_q;

  always_ff @(posedge clk) begin
    if (state == ST_LOAD) begin
      bin_q <= bin;
      log2_np_q <= log2_np;
      beta_q <= beta;
      dc_frac_q <= dc_frac;
      dc_ambig_q <= dc_ambig;
      phase0_q <= phase0;
      phase1_q <= phase1;
      cell0_q <= cell0;
    end
  end

  // Shared multiplier
  logic [MUL_A_W-1:0] mul_a;
  logic [MUL_B_W-1:0] mul_b;
  logic [MUL_PROD_W-1:0] mul_prod;

  // Bit 128 of the product is never used, so the multiplier drops it
  lip_phgen_mul #(
      .A_W   (MUL_A_W),
      .B_W   (MUL_B_W),
      .PROD_W(MUL_PROD_W)
  ) u_mul (
      .clk (clk),
      .a   (mul_a),
      .b   (mul_b),
      .prod(mul_prod)
  );

  // Band of the centroid
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [33:0] dc_round;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [NU_W-1:0] low_bin;
  logic signed [NU_W-1:0] half_band;
  logic [LOG2_N_MAX-1:0] bin_mask;
  index_t entry;
  logic signed [NU_W-1:0] nu;
  logic [NU_W-1:0] nu_abs;

  assign dc_round = (34'(signed'(dc_frac_q)) + (34'sd1 <<< (32 - int'(log2_np_q))) - 34'sd1) >>>
      (32 - int'(log2_np_q));
  assign half_band = NU_W'(1) <<< (log2_np_q - 1);
  assign low_bin = NU_W'(dc_round) - half_band;
  assign bin_mask = LOG2_N_MAX'((1 << log2_np_q) - 1);
  assign entry = (bin_q - index_t'(low_bin)) & bin_mask;
  assign nu = (NU_W'(signed'(dc_ambig_q)) <<< log2_np_q) + low_bin + NU_W'(entry);
  assign nu_abs = nu[NU_W-1] ? NU_W'(-nu) : NU_W'(nu);

  // Recurrence registers
  logic [63:0] x_value;
  logic [64:0] root;
  logic [129:0] radicand;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REM_W-1:0] remainder;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [REM_W-1:0] divisor;
  logic [63:0] quotient;
  logic [REM_W-1:0] root_shifted;
  logic [REM_W-1:0] root_trial;
  logic [REM_W-1:0] quot_shifted;
  logic shift_saturates;

  assign x_out = x_value;
  assign root_out = root;

  assign root_shifted = {remainder[REM_W-3:0], radicand[129:128]};
  assign root_trial   = REM_W'({root, 2'b01});
  assign quot_shifted = {remainder[REM_W-2:0], 1'b0};

  // Trial subtraction shared by the root and the divisions. Both halves of
  // the upper part are formed ahead of the lower borrow (carry select), which
  // keeps the carry chain of a recurrence step at 35 bits.
  logic [REM_W-1:0] minuend;
  logic [REM_W-1:0] subtrahend;
  logic [REM_HALF_W:0] diff_low;
  logic [REM_HALF_W:0] diff_high;
  logic [REM_HALF_W:0] diff_high_borrow;
  logic low_borrow;
  logic [REM_HALF_W:0] diff_upper;
  logic [REM_W-1:0] trial_diff;
  logic trial_fits;

  assign minuend = (state == ST_ROOT) ? root_shifted : quot_shifted;
  assign subtrahend = (state == ST_ROOT) ? root_trial : divisor;
  assign diff_low = {1'b0, minuend[REM_HALF_W-1:0]} + {1'b1, ~subtrahend[REM_HALF_W-1:0]} +
      (REM_HALF_W + 1)'(1);
  assign diff_high = {1'b0, minuend[REM_W-1:REM_HALF_W]} +
      {1'b1, ~subtrahend[REM_W-1:REM_HALF_W]} + (REM_HALF_W + 1)'(1);
  assign diff_high_borrow = {1'b0, minuend[REM_W-1:REM_HALF_W]} +
      {1'b1, ~subtrahend[REM_W-1:REM_HALF_W]};

  assign low_borrow = diff_low[REM_HALF_W];
  assign diff_upper = low_borrow ? diff_high_borrow : diff_high;
  assign trial_diff = {diff_upper[REM_HALF_W-1:0], diff_low[REM_HALF_W-1:0]};
  assign trial_fits = !diff_upper[REM_HALF_W];

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      state <= start ? ST_LOAD : ST_IDLE;
      step  <= '0;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      unique case (state)
        ST_IDLE: ;

        ST_LOAD: state <= ST_BIN;

        ST_BIN: begin
          win_idx <= entry;
          mul_a <= MUL_A_W'(nu_abs);
          mul_b <= MUL_B_W'(beta_q);
          step <= '0;
          state <= ST_BETA;
        end

        // b = |beta * nu| * 2^64, then x = b^2
        ST_BETA: begin
          step <= step + 1'b1;
          if (step == 7'(MUL_LAT)) begin
            mul_a <= MUL_A_W'(64'(mul_prod << (32 - int'(log2_np_q))));
            mul_b <= 64'(mul_prod << (32 - int'(log2_np_q)));
            step  <= '0;
            state <= ST_SQUARE;
          end
        end

        ST_SQUARE: begin
          step <= step + 1'b1;
          if (step == 7'(MUL_LAT)) begin
            x_value  <= mul_prod[127:64];
            radicand <= {2'b00, 64'(~mul_prod[127:64]) + 64'd1, 64'd0};
            if (mul_prod[127:64] == '0) radicand <= {2'b01, 128'd0};
            remainder <= '0;
            root <= '0;
            step <= '0;
            state <= ST_ROOT;
          end
        end

        // D = floor(sqrt((2^64 - X) * 2^64))
        ST_ROOT: begin
          radicand <= radicand << 2;
          if (trial_fits) begin
            remainder <= trial_diff;
            root <= {root[63:0], 1'b1};
          end else begin
            remainder <= root_shifted;
            root <= {root[63:0], 1'b0};
          end
          step <= step + 1'b1;
          if (step == 7'(ROOT_STEPS - 1)) begin
            step  <= '0;
            state <= ST_ONE_MINUS;
          end
        end

        // E = floor(X * 2^64 / (2^64 + D))
        ST_ONE_MINUS: begin
          if (step == '0) begin
            remainder <= REM_W'(x_value);
            divisor <= REM_W'({1'b1, 64'd0}) + REM_W'(root);
            quotient <= '0;
            step <= 7'd1;
          end else begin
            if (trial_fits) begin
              remainder <= trial_diff;
              quotient  <= {quotient[62:0], 1'b1};
            end else begin
              remainder <= quot_shifted;
              quotient  <= {quotient[62:0], 1'b0};
            end
            step <= step + 1'b1;
            if (step == 7'(QUOT_STEPS)) begin
              step  <= '0;
              state <= ST_SHIFT;
            end
          end
        end

        // S = floor(E * 2^64 / D), saturated. A saturated S still runs all
        // 64 steps and is replaced at the end, so that every bin takes the
        // same time and the pass C and S2 rate bounds hold for any scene.
        ST_SHIFT: begin
          if (step == '0) begin
            remainder <= REM_W'(quotient);
            divisor <= REM_W'(root);
            shift_saturates <= {1'b0, quotient} >= root;
            quotient <= '0;
            step <= 7'd1;
          end else begin
            if (trial_fits) begin
              remainder <= trial_diff;
              quotient  <= {quotient[62:0], 1'b1};
            end else begin
              remainder <= quot_shifted;
              quotient  <= {quotient[62:0], 1'b0};
            end
            step <= step + 1'b1;
            if (step == 7'(QUOT_STEPS)) begin
              if (shift_saturates) quotient <= '1;
              step  <= '0;
              state <= ST_OUTPUT;
            end
          end
        end

        // Start values and slopes
        ST_OUTPUT: begin
          step <= step + 1'b1;
          unique case (step)
            7'd0: begin
              mul_a <= MUL_A_W'(root);
              mul_b <= phase0_q;
            end
            7'd1: mul_b <= phase1_q;
            7'd2: begin
              mul_a <= MUL_A_W'(quotient);
              mul_b <= cell0_q;
            end
            default: ;
          endcase
          if (step == 7'(MUL_LAT + 1)) phase_start <= mul_prod[95:32];
          if (step == 7'(MUL_LAT + 2)) phase_slope <= mul_prod[95:32];
          if (step == 7'(MUL_LAT + 3)) begin
            shift_start <= mul_prod[127:32];
            shift_slope <= quotient;
            state <= ST_DONE;
          end
        end

        ST_DONE: begin
          done  <= 1'b1;
          state <= ST_IDLE;
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

endmodule
