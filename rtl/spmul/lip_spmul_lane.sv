// One multiply lane of lip_spmul in either build. A beat enters when the
// output FIFO is sure to have room, joined with a phasor beat if use_phasor is
// set, and the parent reads its store in the same cycle. The lane forms
// cmul(x, w * phasor) with the store value w as window, cmul(x, phasor)
// without WINDOW, or cmul(x, s) with the store word s for a beat without a
// phasor. The pipeline never waits, so backpressure only holds beats at the
// entry.
module lip_spmul_lane
  import lip_pkg::*;
#(
    parameter bit WINDOW = 1'b1,
    parameter bit PHASOR_ONLY = 1'b0
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  flush,
    input  logic  enable,
    input  logic  use_phasor,
    input  logic  in_valid,
    output logic  in_ready,
    input  cplx_t in_data,
    input  logic  in_last,
    input  logic  in_eop,
    input  tag_t  in_tag,
    input  logic  phasor_valid,
    output logic  phasor_ready,
    input  cplx_t phasor,
    input  logic  phasor_last,
    input  tag_t  phasor_tag,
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

  // Entry
  logic fire;
  logic pop;
  logic can_enter;
  logic [OCC_W-1:0] occupancy;

  assign can_enter = enable && occupancy < OCC_W'(FIFO_DEPTH);
  assign in_ready = can_enter && (phasor_valid || !use_phasor);
  assign phasor_ready = can_enter && in_valid && use_phasor;
  assign fire = in_valid && in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      occupancy <= '0;
    end else if (fire != pop) begin
      occupancy <= pop ? occupancy - 1'b1 : occupancy + 1'b1;
    end
  end

  // Pipeline registers
  logic [PIPE_LAT-1:0] valid_pipe;
  logic [PIPE_LAT-1:0] use_phasor_pipe;
  ctl_t ctl_pipe[PIPE_LAT];
  cplx_t data_pipe[SCALE_LAT];
  cplx_t phasor_pipe[SCALE_LAT];
  cplx_t store_delay[FP_MUL_LAT];
  cplx_t phasor_coeff;
  cplx_t coeff;
  cplx_t product;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[PIPE_LAT-2:0], fire};
    end
  end

  always_ff @(posedge clk) begin
    ctl_pipe[0] <= '{last: in_last, eop: in_eop, tag: in_tag};
    data_pipe[0] <= in_data;
    phasor_pipe[0] <= phasor;
    use_phasor_pipe <= {use_phasor_pipe[PIPE_LAT-2:0], use_phasor};
    store_delay[0] <= store_word;
    for (int stage = 1; stage < PIPE_LAT; stage++) ctl_pipe[stage] <= ctl_pipe[stage-1];
    for (int stage = 1; stage < SCALE_LAT; stage++) begin
      data_pipe[stage]   <= data_pipe[stage-1];
      phasor_pipe[stage] <= phasor_pipe[stage-1];
    end
    for (int stage = 1; stage < FP_MUL_LAT; stage++) store_delay[stage] <= store_delay[stage-1];
  end

  // Phasor, times the window or as it is
  if (WINDOW) begin : g_window
    lip_cmul_real u_scale (
        .clk(clk),
        .en (1'b1),
        .x  (phasor_pipe[RAM_RD_LAT-1]),
        .w  (store_word.re),
        .y  (phasor_coeff)
    );
  end else begin : g_plain
    assign phasor_coeff = phasor_pipe[SCALE_LAT-1];
  end

  assign coeff = use_phasor_pipe[SCALE_LAT-1] ? phasor_coeff : store_delay[FP_MUL_LAT-1];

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

  // With PHASOR_ONLY a beat without a phasor carries no sample and is written
  // as zeros, as in the second RD lane in pass A
  always_comb begin
    fifo_in.ctl  = ctl_pipe[PIPE_LAT-1];
    fifo_in.data = product;
    if (PHASOR_ONLY && !use_phasor_pipe[PIPE_LAT-1]) fifo_in.data = '0;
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
