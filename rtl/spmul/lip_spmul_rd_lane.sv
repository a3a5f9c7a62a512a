// One lane of a pass A or pass C beat in the RD build. A beat enters while
// room is high, and the lane forms cmul(x, s) with the store word s in pass A,
// or cmul(x, s.re * phasor) in pass C, into its own output FIFO. The pipeline
// never waits, so backpressure only holds beats at the entry. With
// PASS_C_ONLY the lane carries a sample in pass C only and writes zeros in
// pass A.
module lip_spmul_rd_lane
  import lip_pkg::*;
#(
    parameter bit PASS_C_ONLY = 1'b0
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  flush,
    input  pass_t pass_type,
    output logic  room,
    input  logic  in_valid,
    input  cplx_t in_data,
    input  logic  in_last,
    input  logic  in_eop,
    input  tag_t  in_tag,
    input  cplx_t phasor,
    input  cplx_t store_word,
    output logic  out_valid,
    input  logic  out_ready,
    output cplx_t out_data,
    output logic  out_last,
    output logic  out_eop,
    output tag_t  out_tag
);

  localparam int SCALE_LAT = RAM_RD_LAT + FP_MUL_LAT;
  localparam int PIPE_LAT = SCALE_LAT + CMUL_LAT;
  localparam int FIFO_DEPTH = PIPE_LAT + 4;
  localparam int OCC_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    logic last;
    logic eop;
    tag_t tag;
  } ctl_t;

  typedef struct packed {
    ctl_t  ctl;
    cplx_t data;
  } beat_t;

  // Beats in the pipeline or the FIFO
  logic pop;
  logic [OCC_W-1:0] occupancy;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      occupancy <= '0;
    end else if (in_valid != pop) begin
      occupancy <= pop ? occupancy - 1'b1 : occupancy + 1'b1;
    end
  end

  assign room = occupancy < OCC_W'(FIFO_DEPTH);

  // Pipeline registers
  logic [PIPE_LAT-1:0] valid_pipe;
  logic [PIPE_LAT-1:0] is_c_pipe;
  ctl_t ctl_pipe[PIPE_LAT];
  cplx_t data_pipe[SCALE_LAT];
  cplx_t phasor_pipe[RAM_RD_LAT];
  cplx_t store_delay[FP_MUL_LAT];
  cplx_t scaled;
  cplx_t coeff;
  cplx_t product;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[PIPE_LAT-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    ctl_pipe[0] <= '{last: in_last, eop: in_eop, tag: in_tag};
    data_pipe[0] <= in_data;
    phasor_pipe[0] <= phasor;
    is_c_pipe <= {is_c_pipe[PIPE_LAT-2:0], pass_type == PASS_C};
    store_delay[0] <= store_word;
    for (int stage = 1; stage < PIPE_LAT; stage++) ctl_pipe[stage] <= ctl_pipe[stage-1];
    for (int stage = 1; stage < SCALE_LAT; stage++) data_pipe[stage] <= data_pipe[stage-1];
    for (int stage = 1; stage < RAM_RD_LAT; stage++) phasor_pipe[stage] <= phasor_pipe[stage-1];
    for (int stage = 1; stage < FP_MUL_LAT; stage++) store_delay[stage] <= store_delay[stage-1];
  end

  // Window times phasor, or the store word as it is
  lip_cmul_real u_scale (
      .clk(clk),
      .en (1'b1),
      .x  (phasor_pipe[RAM_RD_LAT-1]),
      .w  (store_word.re),
      .y  (scaled)
  );

  assign coeff = is_c_pipe[SCALE_LAT-1] ? scaled : store_delay[FP_MUL_LAT-1];

  lip_cmul u_mult (
      .clk(clk),
      .en (1'b1),
      .x  (data_pipe[SCALE_LAT-1]),
      .w  (coeff),
      .y  (product)
  );

  // Output FIFO
  beat_t fifo_in;
  beat_t fifo_out;
  logic fifo_rst_n;
  logic fifo_in_ready;
  logic [OCC_W-1:0] fifo_count;

  always_comb begin
    fifo_in.ctl  = ctl_pipe[PIPE_LAT-1];
    fifo_in.data = product;
    if (PASS_C_ONLY && !is_c_pipe[PIPE_LAT-1]) fifo_in.data = '0;
  end

  assign fifo_rst_n = rst_n && !flush;

  lip_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (fifo_rst_n),
      .in_valid (valid_pipe[PIPE_LAT-1]),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  assign pop = out_valid && out_ready;

  assign out_data = fifo_out.data;
  assign out_last = fifo_out.ctl.last;
  assign out_eop = fifo_out.ctl.eop;
  assign out_tag = fifo_out.ctl.tag;

endmodule
