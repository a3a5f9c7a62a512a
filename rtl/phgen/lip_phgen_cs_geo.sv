// Geometry engine of one Doppler bin for chirp scaling. lip_phgen_geo finds
// the bin's window entry, x, D and S = 1/D - 1 with its digit recurrences.
// A short program of signed multiplies on one shared multiplier, and one
// restoring division for a_m * alpha, then gives the start values, steps and
// second differences of the Φ1, Φ2 and Φ3 recurrences.
module lip_phgen_cs_geo
  import lip_pkg::*;
  import lip_phgen_cs_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           start,
    input  index_t         bin,
    input  log2n_t         log2_np,
    input  log2n_t         log2_nr,
    input  count_t         chirp_len,
    input  logic    [63:0] chirp_a,
    input  logic    [31:0] beta,
    input  logic    [31:0] dc_frac,
    input  logic    [ 7:0] dc_ambig,
    input  logic    [63:0] phase0,
    input  logic    [63:0] phase1,
    input  logic    [63:0] cell0,
    input  logic    [63:0] eref,
    input  logic    [63:0] sref,
    input  logic    [63:0] cellref,
    input  logic    [63:0] g_word,
    input  logic    [63:0] w_word,
    output logic           done,
    output seeds_t         seeds
);

  localparam int MUL_LAT = 3;
  localparam int WIDE_W = 150;
  localparam int QUOT_STEPS = 64;
  localparam int REM_W = 68;

  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_GEO,
    ST_OPS,
    ST_DIVIDE,
    ST_SEEDS,
    ST_DONE
  } state_t;

  state_t state;
  logic [6:0] step;
  logic [4:0] op;

  // Bin geometry
  logic geo_done;
  index_t geo_win_idx;
  logic [63:0] geo_s;
  logic [63:0] geo_x;
  logic [64:0] geo_root;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [63:0] geo_phase_start;
  logic [63:0] geo_phase_slope;
  logic [95:0] geo_shift_start;
  /* verilator lint_on UNUSEDSIGNAL */

  lip_phgen_geo u_geo (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .bin        (bin),
      .log2_np    (log2_np),
      .beta       (beta),
      .dc_frac    (dc_frac),
      .dc_ambig   (dc_ambig),
      .phase0     (64'd0),
      .phase1     (64'd0),
      .cell0      (64'd0),
      .done       (geo_done),
      .win_idx    (geo_win_idx),
      .phase_start(geo_phase_start),
      .phase_slope(geo_phase_slope),
      .shift_start(geo_shift_start),
      .shift_slope(geo_s),
      .x_out      (geo_x),
      .root_out   (geo_root)
  );

  // Values of the bin, all two's complement
  wide_t x_value;
  wide_t d_value;
  wide_t s_value;
  wide_t t_value;
  wide_t t2;
  wide_t t3;
  wide_t z_value;
  wide_t u_value;
  wide_t alpha;
  wide_t m_value;
  wide_t p1;
  wide_t p3;
  wide_t h3;
  wide_t nr;
  wide_t nr_m2;
  wide_t r0;
  wide_t r0_2;
  wide_t v_value;
  wide_t n2;
  wide_t dd;
  wide_t n3;
  // Only the low 64 bits of the phase terms matter, as phases wrap
  /* verilator lint_off UNUSEDSIGNAL */
  wide_t q_value;
  wide_t l_value;
  wide_t c1;
  wide_t c0;
  wide_t f0;
  wide_t f1;
  wide_t c31;
  wide_t c30;
  /* verilator lint_on UNUSEDSIGNAL */
  logic p1_negative;
  index_t win_idx;

  // Job constants
  wide_t chirp_wide;
  wide_t g_wide;
  wide_t w_wide;
  wide_t eref_wide;
  wide_t cellref_wide;
  wide_t cell0_wide;
  wide_t sref_one;
  wide_t chirp_half;
  wide_t chirp_frac;

  assign chirp_wide = WIDE_W'(signed'(chirp_a));
  assign g_wide = WIDE_W'(signed'(g_word));
  assign w_wide = WIDE_W'(signed'(w_word));
  assign eref_wide = WIDE_W'(eref);
  assign cellref_wide = WIDE_W'(cellref);
  assign cell0_wide = WIDE_W'(cell0);
  assign sref_one = WIDE_W'({1'b1, sref});
  assign chirp_half = WIDE_W'(chirp_len) <<< 31;
  assign chirp_frac = WIDE_W'(chirp_len) <<< (63 - int'(log2_nr));

  // Shared multiplier. Both operands are sign-extended to the product width,
  // so the product modulo 2^WIDE_W is the exact signed product.
  wide_t mul_a;
  wide_t mul_b;
  logic [WIDE_W-1:0] mul_prod;
  wide_t op_a;
  wide_t op_b;
  logic [6:0] op_shift;
  wide_t product;
  wide_t result;

  lip_phgen_mul #(
      .A_W   (WIDE_W),
      .B_W   (WIDE_W),
      .PROD_W(WIDE_W)
  ) u_mul (
      .clk (clk),
      .a   (mul_a),
      .b   (mul_b),
      .prod(mul_prod)
  );

  assign product = wide_t'(mul_prod);
  assign result  = product >>> op_shift;

  // Program: operands and shift of each multiply
  always_comb begin
    op_a = '0;
    op_b = '0;
    op_shift = 7'd64;
    unique case (op)
      5'd0: begin
        op_a = t_value;
        op_b = t_value;
      end
      5'd1: begin
        op_a = t2;
        op_b = t_value;
      end
      5'd2: begin
        op_a = x_value;
        op_b = t3;
      end
      5'd3: begin
        op_a = g_wide;
        op_b = z_value;
        op_shift = 7'd48;
      end
      5'd4: begin
        op_a = eref_wide;
        op_b = t_value;
      end
      5'd5: begin
        op_a = chirp_wide[WIDE_W-1] ? -chirp_wide : chirp_wide;
        op_b = alpha[WIDE_W-1] ? -alpha : alpha;
      end
      5'd6: begin
        op_a = p1;
        op_b = alpha;
      end
      5'd7: begin
        op_a = cellref_wide;
        op_b = t_value;
      end
      5'd8: begin
        op_a = cellref_wide;
        op_b = sref_one;
      end
      5'd9: begin
        op_a = w_wide;
        op_b = u_value;
        op_shift = 7'd48;
      end
      5'd10: begin
        op_a = v_value;
        op_b = d_value;
      end
      5'd11: begin
        op_a = v_value;
        op_b = sref_one;
      end
      5'd12: begin
        op_a = cellref_wide;
        op_b = s_value - WIDE_W'(sref);
        op_shift = 7'(32 + int'(log2_nr));
      end
      5'd13: begin
        op_a = p1;
        op_b = nr_m2;
        op_shift = 7'd32;
      end
      5'd14: begin
        op_a = nr;
        op_b = nr;
        op_shift = 7'd32;
      end
      5'd15: begin
        op_a = p1;
        op_b = n2;
        op_shift = 7'd32;
      end
      5'd16: begin
        op_a = d_value;
        op_b = eref_wide;
      end
      5'd17: begin
        op_a = WIDE_W'(phase0);
        op_b = dd;
        op_shift = 7'd32;
      end
      5'd18: begin
        op_a = WIDE_W'(phase1);
        op_b = dd;
        op_shift = 7'd32;
      end
      5'd19: begin
        op_a = p3;
        op_b = r0_2;
        op_shift = 7'd32;
      end
      5'd20: begin
        op_a = r0;
        op_b = r0;
        op_shift = 7'd32;
      end
      default: begin
        op_a = h3;
        op_b = n3;
        op_shift = 7'd32;
      end
    endcase
  end

  // Division of a_m * alpha: floor(M * 2^64 / U) on magnitudes
  // The top bit only ever shifts out
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REM_W-1:0] remainder;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [REM_W-1:0] rem_shifted;
  logic [REM_W-1:0] divisor;
  logic [63:0] quotient;
  logic quot_fits;

  assign rem_shifted = {remainder[REM_W-2:0], 1'b0};
  assign divisor = REM_W'(u_value);
  assign quot_fits = rem_shifted >= divisor;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      state <= start ? ST_GEO : ST_IDLE;
      step  <= '0;
      op    <= '0;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      unique case (state)
        ST_IDLE: ;

        ST_GEO: begin
          if (geo_done) begin
            win_idx <= geo_win_idx;
            x_value <= WIDE_W'(geo_x);
            d_value <= WIDE_W'(geo_root);
            s_value <= WIDE_W'(geo_s);
            t_value <= WIDE_W'({1'b1, geo_s});
            op <= '0;
            step <= '0;
            state <= ST_OPS;
          end
        end

        ST_OPS: begin
          step <= step + 1'b1;
          if (step == '0) begin
            mul_a <= op_a;
            mul_b <= op_b;
          end
          if (step == 7'(MUL_LAT + 1)) begin
            step <= '0;
            op   <= op + 1'b1;
            unique case (op)
              5'd0: t2 <= result;
              5'd1: t3 <= result;
              5'd2: z_value <= result;
              5'd3: u_value <= (wide_t'(1) <<< 64) - result;
              5'd4: alpha <= s_value - result;
              5'd5: begin
                m_value <= result;
                p1_negative <= chirp_a[63] ^ alpha[WIDE_W-1];
                state <= ST_DIVIDE;
              end
              5'd6: begin
                p3 <= p1 + result;
                h3 <= -(p1 + result);
              end
              5'd7: begin
                nr <= result - cell0_wide + chirp_half;
                nr_m2 <= (cell0_wide - chirp_half - result) <<< 1;
              end
              5'd8: begin
                r0 <= result - cell0_wide;
                r0_2 <= (result - cell0_wide) <<< 1;
              end
              5'd9: v_value <= result;
              5'd10: v_value <= result;
              5'd11: q_value <= result >>> (2 * int'(log2_nr));
              5'd12: l_value <= result + chirp_frac;
              5'd13: c1 <= result;
              5'd14: n2 <= result;
              5'd15: c0 <= result;
              5'd16: dd <= d_value - result;
              5'd17: f0 <= result;
              5'd18: f1 <= result;
              5'd19: c31 <= result;
              5'd20: n3 <= result;
              default: begin
                c30 <= result;
                state <= ST_SEEDS;
              end
            endcase
          end
        end

        // P1, saturated if firmware broke the limit on Y
        ST_DIVIDE: begin
          if (step == '0) begin
            remainder <= REM_W'(m_value);
            quotient <= '0;
            step <= 7'd1;
            if (m_value >= u_value) begin
              quotient <= '1;
              step <= 7'(QUOT_STEPS + 1);
            end
          end else if (step == 7'(QUOT_STEPS + 1)) begin
            p1 <= p1_negative ? -WIDE_W'(quotient) : WIDE_W'(quotient);
            step <= '0;
            state <= ST_OPS;
          end else begin
            if (quot_fits) begin
              remainder <= rem_shifted - divisor;
              quotient  <= {quotient[62:0], 1'b1};
            end else begin
              remainder <= rem_shifted;
              quotient  <= {quotient[62:0], 1'b0};
            end
            step <= step + 1'b1;
          end
        end

        ST_SEEDS: begin
          seeds.win_idx <= win_idx;
          seeds.phase1 <= c0[63:0];
          seeds.step1 <= c1[63:0] + p1[63:0];
          seeds.second1 <= {p1[62:0], 1'b0};
          seeds.step2_low <= q_value[63:0] + l_value[63:0];
          seeds.phase2_high <= (q_value[63:0] << (2 * int'(log2_nr) - 2)) -
              (l_value[63:0] << (int'(log2_nr) - 1));
          seeds.step2_high <= q_value[63:0] - (q_value[63:0] << log2_nr) + l_value[63:0];
          seeds.second2 <= {q_value[62:0], 1'b0};
          seeds.phase3 <= f0[63:0] + c30[63:0];
          seeds.step3 <= f1[63:0] + c31[63:0] + h3[63:0];
          seeds.second3 <= {h3[62:0], 1'b0};
          state <= ST_DONE;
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
