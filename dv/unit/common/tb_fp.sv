// Binary32 operators against the C model, bit for bit
`include "dv/unit/common/tb_watchdog.svh"

module tb_fp;
  import lip_pkg::*;

  import "DPI-C" function int unsigned common_fp_add(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned common_fp_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function void common_cmul(
    input  int unsigned x_re,
    input  int unsigned x_im,
    input  int unsigned w_re,
    input  int unsigned w_im,
    output int unsigned y_re,
    output int unsigned y_im
  );
  import "DPI-C" function void common_cmul_real(
    input  int unsigned x_re,
    input  int unsigned x_im,
    input  int unsigned w,
    output int unsigned y_re,
    output int unsigned y_im
  );
  import "DPI-C" function void common_i2f(
    input  int unsigned raw,
    output int unsigned y_re,
    output int unsigned y_im
  );

  localparam int RANDOM_VECTORS = 250000;
  localparam int MAX_REPORTS = 10;

  // Corner values
  localparam int CORNER_COUNT = 34;
  localparam fp32_t CORNERS[CORNER_COUNT] = '{
      32'h0000_0000,
      32'h8000_0000,  // zeros
      32'h0000_0001,
      32'h8000_0001,
      32'h007F_FFFF,
      32'h807F_FFFF,  // subnormals
      32'h0080_0000,
      32'h8080_0000,
      32'h0080_0001,
      32'h0100_0000,  // smallest normals
      32'h3F80_0000,
      32'hBF80_0000,
      32'h3F80_0001,
      32'h3F7F_FFFF,  // around one
      32'h3FFF_FFFF,
      32'h4000_0000,
      32'h3FC0_0000,
      32'hBFC0_0000,
      32'h3380_0000,
      32'h3400_0000,
      32'h4B80_0000,
      32'hCB80_0001,  // 2^-24, 2^-23, 2^24
      32'h7F7F_FFFF,
      32'hFF7F_FFFF,
      32'h7F00_0000,
      32'h7EFF_FFFF,  // largest finite
      32'h7F80_0000,
      32'hFF80_0000,  // infinities
      32'h7FC0_0000,
      32'hFFC0_0000,
      32'h7F80_0001,
      32'h7FBF_FFFF,  // NaNs
      32'hFFFF_FFFF,
      32'h1F80_0000  // NaN, 2^-64
  };

  localparam int RAW_CORNER_COUNT = 10;
  localparam logic [15:0] RAW_CORNERS[RAW_CORNER_COUNT] = '{
      16'h0000,
      16'h0001,
      16'hFFFF,
      16'h7FFF,
      16'h8000,
      16'h8001,
      16'h4000,
      16'h00FF,
      16'h0100,
      16'hC000
  };

  logic clk = 1'b0;
  logic en;

  always #5 clk = !clk;

  // Devices under test
  fp32_t add_a;
  fp32_t add_b;
  fp32_t add_sum;
  fp32_t mul_a;
  fp32_t mul_b;
  fp32_t mul_prod;
  cplx_t cmul_x;
  cplx_t cmul_w;
  cplx_t cmul_y;
  cplx_t real_x;
  fp32_t real_w;
  cplx_t real_y;
  logic [31:0] raw;
  cplx_t i2f_y;

  lip_fp_add u_add (
      .clk(clk),
      .en (en),
      .a  (add_a),
      .b  (add_b),
      .sum(add_sum)
  );

  lip_fp_mul u_mul (
      .clk (clk),
      .en  (en),
      .a   (mul_a),
      .b   (mul_b),
      .prod(mul_prod)
  );

  lip_cmul u_cmul (
      .clk(clk),
      .en (en),
      .x  (cmul_x),
      .w  (cmul_w),
      .y  (cmul_y)
  );

  lip_cmul_real u_cmul_real (
      .clk(clk),
      .en (en),
      .x  (real_x),
      .w  (real_w),
      .y  (real_y)
  );

  lip_i2f u_i2f (
      .clk(clk),
      .en (en),
      .raw(raw),
      .y  (i2f_y)
  );

  // Operand generators
  function automatic fp32_t make_fp(logic sign, int exp, logic [22:0] frac);
    if (exp < 0) exp = 0;
    if (exp > 255) exp = 255;
    return {sign, 8'(exp), frac};
  endfunction

  function automatic logic [22:0] short_frac();
    return {12'($urandom), 11'd0};
  endfunction

  function automatic fp32_t any_value();
    logic sign = 1'($urandom);
    case ($urandom_range(
        0, 9
    ))
      0: return CORNERS[$urandom_range(0, CORNER_COUNT-1)];
      1, 2: return $urandom;
      3, 4, 5: return make_fp(sign, $urandom_range(100, 154), 23'($urandom));
      6: return make_fp(sign, $urandom_range(100, 154), short_frac());
      7: return make_fp(sign, $urandom_range(0, 30), 23'($urandom));
      8: return make_fp(sign, $urandom_range(220, 255), 23'($urandom));
      default: return make_fp(sign, $urandom_range(1, 254), 23'($urandom));
    endcase
  endfunction

  task automatic add_operands(output fp32_t a, output fp32_t b);
    logic sign = 1'($urandom);
    int   a_exp = $urandom_range(1, 254);
    case ($urandom_range(
        0, 7
    ))
      0: begin
        a = any_value();
        b = any_value();
      end
      1: begin
        // Massive cancellation
        a = make_fp(sign, a_exp, 23'($urandom));
        b = {!a[31], a[30:0] + 31'($signed($urandom_range(0, 16)) - 8)};
      end
      2: begin
        // Large exponent difference
        a = make_fp(sign, a_exp, 23'($urandom));
        b = make_fp(1'($urandom), a_exp - $urandom_range(0, 40), 23'($urandom));
      end
      3: begin
        // Ties, the smaller operand worth half an ulp or a few
        a = make_fp(sign, $urandom_range(30, 250), short_frac());
        b = make_fp(
            1'($urandom),
            int'(a[30:23]) - $urandom_range(
                22, 26
            ),
            ($urandom_range(
                0, 1) != 0) ? 23'd0 : short_frac()
        );
      end
      4: begin
        // Overflow
        a = make_fp(sign, $urandom_range(250, 254), 23'($urandom));
        b = make_fp(($urandom_range(0, 3) == 0) ? !sign : sign, $urandom_range(250, 254),
                    23'($urandom));
      end
      5: begin
        // Results near and below 2^-126
        a = make_fp(sign, $urandom_range(1, 4), 23'($urandom));
        b = make_fp(1'($urandom), $urandom_range(0, 4), 23'($urandom));
      end
      6: begin
        a = make_fp(sign, a_exp, short_frac());
        b = make_fp(1'($urandom), a_exp - $urandom_range(0, 26), short_frac());
      end
      default: begin
        a = $urandom;
        b = $urandom;
      end
    endcase
  endtask

  task automatic mul_operands(output fp32_t a, output fp32_t b);
    logic [22:0] a_frac = 23'($urandom);
    real a_mant = 1.0 + real'(a_frac) / 8388608.0;
    int b_frac;
    int a_exp;
    case ($urandom_range(
        0, 6
    ))
      0: begin
        a = any_value();
        b = any_value();
      end
      1: begin
        // Products just below and at 2^-126
        b_frac = int'($floor((2.0 / a_mant - 1.0) * 8388608.0)) + $urandom_range(0, 8) - 4;
        if (b_frac < 0) b_frac = 0;
        if (b_frac > 8388607) b_frac = 8388607;
        a_exp = $urandom_range(1, 126);
        a = make_fp(1'($urandom), a_exp, a_frac);
        b = make_fp(1'($urandom), 127 - a_exp + $urandom_range(0, 2) - 1, 23'(b_frac));
      end
      2: begin
        // Products near 2^128
        b_frac = int'($floor((2.0 / a_mant - 1.0) * 8388608.0)) + $urandom_range(0, 8) - 4;
        if (b_frac < 0) b_frac = 0;
        if (b_frac > 8388607) b_frac = 8388607;
        a_exp = $urandom_range(127, 254);
        a = make_fp(1'($urandom), a_exp, a_frac);
        b = make_fp(1'($urandom), 381 - a_exp + $urandom_range(0, 2) - 1, 23'(b_frac));
      end
      3: begin
        // Ties
        a = make_fp(1'($urandom), $urandom_range(60, 190), short_frac());
        b = make_fp(1'($urandom), $urandom_range(60, 190), short_frac());
      end
      4: begin
        // Exponent sums around the underflow boundary
        a_exp = $urandom_range(1, 126);
        a = make_fp(1'($urandom), a_exp, a_frac);
        b = make_fp(1'($urandom), 127 - a_exp + $urandom_range(0, 6) - 3, 23'($urandom));
      end
      5: begin
        a = make_fp(1'($urandom), $urandom_range(1, 254), a_frac);
        b = make_fp(1'($urandom), $urandom_range(1, 254), 23'($urandom));
      end
      default: begin
        a = $urandom;
        b = $urandom;
      end
    endcase
  endtask

  // Expected results, in issue order
  fp32_t add_expect[$];
  fp32_t mul_expect[$];
  cplx_t cmul_expect[$];
  cplx_t real_expect[$];
  cplx_t i2f_expect[$];
  int errors = 0;
  int vectors = 0;

  task automatic report(string name, int index, logic [63:0] got, logic [63:0] want);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR %s vector %0d: got %h want %h", name, index, got, want);
    end
  endtask

  // Drive one vector on every device, with en low in some cycles
  task automatic issue(fp32_t a, fp32_t b, cplx_t x, cplx_t w, fp32_t w_real, logic [31:0] sample);
    int unsigned y_re;
    int unsigned y_im;
    while ($urandom_range(
        0, 4
    ) == 0) begin
      en = 1'b0;
      @(negedge clk);
      check(1'b0);
    end
    en = 1'b1;
    add_a = a;
    add_b = b;
    mul_a = a;
    mul_b = b;
    cmul_x = x;
    cmul_w = w;
    real_x = x;
    real_w = w_real;
    raw = sample;
    add_expect.push_back(common_fp_add(a, b));
    mul_expect.push_back(common_fp_mul(a, b));
    common_cmul(x.re, x.im, w.re, w.im, y_re, y_im);
    cmul_expect.push_back({y_im, y_re});
    common_cmul_real(x.re, x.im, w_real, y_re, y_im);
    real_expect.push_back({y_im, y_re});
    common_i2f(sample, y_re, y_im);
    i2f_expect.push_back({y_im, y_re});
    vectors++;
    @(negedge clk);
    check(1'b1);
  endtask

  // Outputs after each clock edge: the oldest vector once the pipe is full,
  // and unchanged when en was low
  fp32_t add_hold;
  fp32_t mul_hold;
  cplx_t cmul_hold;
  cplx_t real_hold;
  cplx_t i2f_hold;
  int add_done = 0;
  int mul_done = 0;
  int cmul_done = 0;
  int real_done = 0;
  int i2f_done = 0;

  logic primed = 1'b0;

  task automatic check(logic advanced);
    if (!primed) begin
      primed = 1'b1;
    end else if (!advanced) begin
      if (add_sum !== add_hold) report("fp_add hold", add_done, 64'(add_sum), 64'(add_hold));
      if (mul_prod !== mul_hold) report("fp_mul hold", mul_done, 64'(mul_prod), 64'(mul_hold));
      if (cmul_y !== cmul_hold) report("cmul hold", cmul_done, cmul_y, cmul_hold);
      if (real_y !== real_hold) report("cmul_real hold", real_done, real_y, real_hold);
      if (i2f_y !== i2f_hold) report("i2f hold", i2f_done, i2f_y, i2f_hold);
    end else begin
      if (add_expect.size() >= FP_ADD_LAT) begin
        if (add_sum !== add_expect[0]) begin
          report("fp_add", add_done, 64'(add_sum), 64'(add_expect[0]));
        end
        void'(add_expect.pop_front());
        add_done++;
      end
      if (mul_expect.size() >= FP_MUL_LAT) begin
        if (mul_prod !== mul_expect[0]) begin
          report("fp_mul", mul_done, 64'(mul_prod), 64'(mul_expect[0]));
        end
        void'(mul_expect.pop_front());
        mul_done++;
      end
      if (cmul_expect.size() >= CMUL_LAT) begin
        if (cmul_y !== cmul_expect[0]) report("cmul", cmul_done, cmul_y, cmul_expect[0]);
        void'(cmul_expect.pop_front());
        cmul_done++;
      end
      if (real_expect.size() >= FP_MUL_LAT) begin
        if (real_y !== real_expect[0]) report("cmul_real", real_done, real_y, real_expect[0]);
        void'(real_expect.pop_front());
        real_done++;
      end
      if (i2f_expect.size() >= I2F_LAT) begin
        if (i2f_y !== i2f_expect[0]) report("i2f", i2f_done, i2f_y, i2f_expect[0]);
        void'(i2f_expect.pop_front());
        i2f_done++;
      end
    end
    add_hold  = add_sum;
    mul_hold  = mul_prod;
    cmul_hold = cmul_y;
    real_hold = real_y;
    i2f_hold  = i2f_y;
  endtask

  initial begin
    fp32_t a;
    fp32_t b;
    cplx_t x;
    cplx_t w;
    int corner_vectors;

    en = 1'b0;
    @(negedge clk);
    check(1'b0);

    // Every pair of corner values
    for (int i = 0; i < CORNER_COUNT; i++) begin
      for (int j = 0; j < CORNER_COUNT; j++) begin
        issue(CORNERS[i], CORNERS[j], {CORNERS[j], CORNERS[i]}, {
              CORNERS[(i+j)%CORNER_COUNT], CORNERS[(i*7+j)%CORNER_COUNT]},
              CORNERS[(i+3*j)%CORNER_COUNT], {
              RAW_CORNERS[i%RAW_CORNER_COUNT], RAW_CORNERS[j%RAW_CORNER_COUNT]});
      end
    end
    corner_vectors = vectors;

    // Random vectors, with the complex operands drawn from both generators
    for (int n = 0; n < RANDOM_VECTORS; n++) begin
      add_operands(a, b);
      mul_operands(x.re, w.re);
      if ($urandom_range(0, 1) != 0) begin
        add_operands(x.im, w.im);
      end else begin
        mul_operands(x.im, w.im);
      end
      if (n % 2 == 0) begin
        issue(a, b, x, w, w.im, $urandom);
      end else begin
        mul_operands(a, b);
        issue(a, b, x, w, w.im, $urandom);
      end
    end

    // Drain
    for (int n = 0; n < CMUL_LAT; n++) issue('0, '0, '0, '0, '0, '0);

    $display(
        "fp: %0d corner and %0d random vectors per operator, %0d add, %0d mul, %0d cmul, %0d cmul_real, %0d i2f checked",
        corner_vectors, RANDOM_VECTORS, add_done, mul_done, cmul_done, real_done, i2f_done);
    begin
      int checked;
      checked = add_done + mul_done + cmul_done + real_done + i2f_done;
      $display("%0d passed, %0d failed", (checked > errors) ? checked - errors : 0, errors);
    end
    if (errors != 0) $fatal(1, "fp: %0d mismatches", errors);
    $finish;
  end

  // First-failure stop and cycle watchdog
  tb_watchdog #(
      .NAME ("fp"),
      .LABEL(""),
      .LIMIT(64'd1_400_000)
  ) u_watchdog (
      .clk        (clk),
      .passed     (add_done + mul_done + cmul_done + real_done + i2f_done - errors),
      .failed     (errors),
      .case_failed(1'b0)
  );

endmodule
