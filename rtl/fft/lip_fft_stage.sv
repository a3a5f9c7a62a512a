// One stage of the radix-2^2 single-path delay feedback pipeline with span
// 2^M. Odd M is a BF2I stage and even M a BF2II stage, whose second operand is
// turned by -j (forward) or +j (inverse) in the last quarter of each 4h block,
// and even M from 2 up is followed by its twiddle multiply. Stages at or above
// log2 N are bypassed for the pass.
module lip_fft_stage
  import lip_pkg::*;
  import lip_fft_pkg::*;
#(
    parameter int LOG2_N = 14,
    parameter int M = 0
) (
    input  logic   clk,
    input  logic   rst_n,
    // Only delay lines in RAM look at flush
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic   flush,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   en,
    input  logic   load,
    input  log2n_t log2_n,
    input  logic   inverse,
    input  cplx_t  x,
    output cplx_t  y
);

  localparam int SPAN = 1 << M;
  localparam bit TYPE_II = (M % 2) == 0;
  localparam bit HAS_TWIDDLE = stage_has_twiddle(M);
  localparam bit FEEDBACK = SPAN >= FP_ADD_LAT;
  localparam int INDEX_W = LOG2_N + 1;
  localparam cplx_t NEG_ZERO = {32'h8000_0000, 32'h8000_0000};

  function automatic cplx_t negate(cplx_t value);
    return {~value.im[31], value.im[30:0], ~value.re[31], value.re[30:0]};
  endfunction

  // Position of the element at the stage input
  logic [INDEX_W-1:0] index;
  logic [INDEX_W-1:0] init_index;
  logic [INDEX_W-1:0] mask;
  logic [INDEX_W-1:0] position;
  logic bypass;
  logic inverse_q;

  always_comb begin
    init_index = '0;
    for (int n = LOG2_N_MIN; n <= LOG2_N; n++) begin
      if (int'(log2_n) == n) init_index = INDEX_W'(-stage_offset(M, n));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index <= '0;
      mask <= '0;
      bypass <= 1'b1;
      inverse_q <= 1'b0;
    end else if (load) begin
      index <= init_index;
      mask <= (INDEX_W'(1) << log2_n) - INDEX_W'(1);
      bypass <= int'(log2_n) <= M;
      inverse_q <= inverse;
    end else if (en) begin
      index <= index + INDEX_W'(1);
    end
  end

  assign position = index & mask;

  // Second operand
  logic  phase;
  logic  rotate;
  cplx_t b_rot;

  assign phase = position[M];

  if (TYPE_II && (M + 1 < INDEX_W)) begin : g_rotate
    assign rotate = position[M+1];
  end else begin : g_no_rotate
    assign rotate = 1'b0;
  end

  always_comb begin
    b_rot = x;
    if (rotate) begin
      if (inverse_q) begin
        b_rot.re = {~x.im[31], x.im[30:0]};
        b_rot.im = x.re;
      end else begin
        b_rot.re = x.im;
        b_rot.im = {~x.re[31], x.re[30:0]};
      end
    end
  end

  // Butterfly
  cplx_t sum_a;
  cplx_t sum_b;
  cplx_t diff_a;
  cplx_t diff_b;
  cplx_t sum_out;
  cplx_t diff_out;
  cplx_t butterfly;

  if (FEEDBACK) begin : g_feedback

    // The adders also move data that only passes through: adding -0 returns
    // every operand unchanged, so the delay line holds the inputs of the first
    // half-block and the stage output is always the sum adder.
    cplx_t fed;

    if (SPAN == FP_ADD_LAT) begin : g_adder_only
      assign fed = diff_out;
    end else begin : g_delay
      lip_fft_delay #(
          .WIDTH(CPLX_W),
          .DELAY(SPAN - FP_ADD_LAT)
      ) u_delay (
          .clk  (clk),
          .rst_n(rst_n),
          .flush(flush),
          .en   (en),
          .din  (diff_out),
          .dout (fed)
      );
    end

    assign sum_a = fed;
    assign sum_b = phase ? b_rot : NEG_ZERO;
    assign diff_a = phase ? fed : x;
    assign diff_b = phase ? negate(b_rot) : NEG_ZERO;
    assign butterfly = sum_out;

  end else begin : g_feedforward

    // The span is shorter than the adder, so both halves are delayed outside the loop
    cplx_t fed;
    cplx_t diff_late;
    logic [FP_ADD_LAT-1:0] phase_line;

    lip_fft_delay #(
        .WIDTH(CPLX_W),
        .DELAY(SPAN)
    ) u_first (
        .clk  (clk),
        .rst_n(rst_n),
        .flush(flush),
        .en   (en),
        .din  (x),
        .dout (fed)
    );

    lip_fft_delay #(
        .WIDTH(CPLX_W),
        .DELAY(SPAN)
    ) u_second (
        .clk  (clk),
        .rst_n(rst_n),
        .flush(flush),
        .en   (en),
        .din  (diff_out),
        .dout (diff_late)
    );

    always_ff @(posedge clk) begin
      if (en) phase_line <= {phase_line[FP_ADD_LAT-2:0], phase};
    end

    assign sum_a = fed;
    assign sum_b = b_rot;
    assign diff_a = fed;
    assign diff_b = negate(b_rot);
    assign butterfly = phase_line[FP_ADD_LAT-1] ? sum_out : diff_late;

  end

  lip_fp_add u_sum_re (
      .clk(clk),
      .en (en),
      .a  (sum_a.re),
      .b  (sum_b.re),
      .sum(sum_out.re)
  );

  lip_fp_add u_sum_im (
      .clk(clk),
      .en (en),
      .a  (sum_a.im),
      .b  (sum_b.im),
      .sum(sum_out.im)
  );

  lip_fp_add u_diff_re (
      .clk(clk),
      .en (en),
      .a  (diff_a.re),
      .b  (diff_b.re),
      .sum(diff_out.re)
  );

  lip_fp_add u_diff_im (
      .clk(clk),
      .en (en),
      .a  (diff_a.im),
      .b  (diff_b.im),
      .sum(diff_out.im)
  );

  // Twiddle multiply
  cplx_t result;

  if (HAS_TWIDDLE) begin : g_twiddle

    localparam int TWIDDLE_AHEAD = TWIDDLE_LAT - FP_ADD_LAT - SPAN;

    cplx_t w;

    lip_fft_twiddle #(
        .LOG2_N(LOG2_N),
        .M     (M)
    ) u_twiddle (
        .clk     (clk),
        .en      (en),
        .position((index + INDEX_W'(TWIDDLE_AHEAD)) & mask),
        .inverse (inverse_q),
        .w       (w)
    );

    lip_cmul u_cmul (
        .clk(clk),
        .en (en),
        .x  (butterfly),
        .w  (w),
        .y  (result)
    );

  end else begin : g_no_twiddle

    assign result = butterfly;

  end

  assign y = bypass ? x : result;

endmodule
