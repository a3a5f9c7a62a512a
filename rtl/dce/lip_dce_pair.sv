// Doppler centroid sums of pass S1. The tap carries two azimuth lines at
// once, cells 2cp and 2cp + 1 with pulses in order, so the previous pulse of
// each lane is the beat before and the cell pairs of a 64-cell block arrive
// together. One running pair per block replaces the line RAM and the
// read-modify-write of pass A.
module lip_dce_pair
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic        launch,
    input logic        stop,
    input logic        taking,
    input logic [31:0] raw_data,
    input logic [31:0] raw_data_odd,
    input logic        raw_last,
    input logic        raw_eop,

    output logic [LOG2_N-1:0] line_pos,
    output logic acc_we,
    output logic acc_final,
    output logic [LOG2_N-7:0] acc_waddr,
    output logic [127:0] acc_wdata
);

  localparam int LOG2_BLOCK = 6;
  localparam int CELL_W = LOG2_N;
  localparam int BLOCK_W = LOG2_N - LOG2_BLOCK;
  localparam int SAMPLE_W = 16;
  localparam int PROD_W = 2 * SAMPLE_W;
  localparam int CORR_W = PROD_W + 1;
  localparam int ACC_W = 64;

  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [ACC_W-1:0] acc_part_t;

  typedef struct packed {
    acc_part_t im;
    acc_part_t re;
  } acc_t;

  localparam int PAIR_W = CELL_W - 1;
  localparam int LOG2_BLOCK_PAIRS = LOG2_BLOCK - 1;
  localparam int PAIR_SUM_W = CORR_W + 1;

  typedef logic [PAIR_W-1:0] pair_index_t;
  typedef logic signed [PAIR_SUM_W-1:0] pair_sum_t;

  // Position of a beat in the pass
  typedef struct packed {
    logic   first;
    logic   block_start;
    logic   block_end;
    logic   eop;
    block_t block;
  } pair_pos_t;

  pair_index_t pair_count;
  cell_t pulse_count;
  logic first_pulse;
  logic in_valid;
  pair_pos_t in_pos;
  logic [1:0][31:0] in_data;
  logic [1:0][31:0] prev_data;
  logic prod_valid;
  pair_pos_t prod_pos;
  prod_t [1:0] prod_ii;
  prod_t [1:0] prod_qq;
  prod_t [1:0] prod_qi;
  prod_t [1:0] prod_iq;
  logic corr_valid;
  pair_pos_t corr_pos;
  corr_t [1:0] corr_re;
  corr_t [1:0] corr_im;
  logic sum_valid;
  pair_pos_t sum_pos;
  pair_sum_t sum_re;
  pair_sum_t sum_im;
  logic run_valid;
  // The first-pulse flags are spent by the time a beat reaches the block pair
  // verilator lint_off UNUSEDSIGNAL
  pair_pos_t run_pos;
  // verilator lint_on UNUSEDSIGNAL
  acc_t run;

  // Raw tap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      pair_count <= '0;
      pulse_count <= '0;
    end else begin
      in_valid <= taking;
      if (launch) begin
        pair_count  <= '0;
        pulse_count <= '0;
      end else if (taking) begin
        pulse_count <= raw_last ? '0 : pulse_count + cell_t'(1);
        if (raw_last) pair_count <= pair_count + pair_index_t'(1);
      end
    end
  end

  assign first_pulse = pulse_count == '0;
  assign line_pos = pulse_count;

  always_ff @(posedge clk) begin
    if (taking) begin
      in_pos.first <= first_pulse;
      in_pos.block_start <= first_pulse && pair_count[LOG2_BLOCK_PAIRS-1:0] == '0;
      in_pos.block_end <= raw_last && (&pair_count[LOG2_BLOCK_PAIRS-1:0]);
      in_pos.eop <= raw_eop;
      in_pos.block <= block_t'(pair_count >> LOG2_BLOCK_PAIRS);
      in_data <= {raw_data_odd, raw_data};
      prev_data <= in_data;
    end
  end

  // Products against the beat before
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      prod_valid <= 1'b0;
    end else begin
      prod_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    prod_pos <= in_pos;
    for (int lane = 0; lane < 2; lane++) begin
      prod_ii[lane] <= prod_t'(sample_t'(in_data[lane][15:0]))
          * prod_t'(sample_t'(prev_data[lane][15:0]));
      prod_qq[lane] <= prod_t'(sample_t'(in_data[lane][31:16]))
          * prod_t'(sample_t'(prev_data[lane][31:16]));
      prod_qi[lane] <= prod_t'(sample_t'(in_data[lane][31:16]))
          * prod_t'(sample_t'(prev_data[lane][15:0]));
      prod_iq[lane] <= prod_t'(sample_t'(in_data[lane][15:0]))
          * prod_t'(sample_t'(prev_data[lane][31:16]));
    end
  end

  // Lag-one products, zero on the first pulse of each line pair
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      corr_valid <= 1'b0;
      sum_valid  <= 1'b0;
      run_valid  <= 1'b0;
      acc_we     <= 1'b0;
    end else begin
      corr_valid <= prod_valid;
      sum_valid  <= corr_valid;
      run_valid  <= sum_valid;
      acc_we     <= run_valid && run_pos.block_end;
    end
  end

  always_ff @(posedge clk) begin
    corr_pos <= prod_pos;
    for (int lane = 0; lane < 2; lane++) begin
      if (prod_pos.first) begin
        corr_re[lane] <= '0;
        corr_im[lane] <= '0;
      end else begin
        corr_re[lane] <= corr_t'(prod_ii[lane]) + corr_t'(prod_qq[lane]);
        corr_im[lane] <= corr_t'(prod_qi[lane]) - corr_t'(prod_iq[lane]);
      end
    end
  end

  // Both lanes, then the running pair of the block
  always_ff @(posedge clk) begin
    sum_pos <= corr_pos;
    sum_re  <= pair_sum_t'(corr_re[0]) + pair_sum_t'(corr_re[1]);
    sum_im  <= pair_sum_t'(corr_im[0]) + pair_sum_t'(corr_im[1]);
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      run_pos <= sum_pos;
      if (sum_pos.block_start) begin
        run.re <= acc_part_t'(sum_re);
        run.im <= acc_part_t'(sum_im);
      end else begin
        run.re <= run.re + acc_part_t'(sum_re);
        run.im <= run.im + acc_part_t'(sum_im);
      end
    end
  end

  always_ff @(posedge clk) begin
    acc_final <= run_pos.eop;
    acc_waddr <= run_pos.block;
    acc_wdata <= run;
  end

endmodule
