// One multiply lane of pass S2. A data beat and a phasor beat enter together
// when the output FIFO is sure to have room, the window value is read from
// the store at the phasor's window index, and the lane forms
// cmul(x, w * phasor), or cmul(x, phasor) without a window. The pipeline
// never waits, so backpressure only holds beats at the entry.
module lip_spmul_lane
  import lip_pkg::*;
#(
    parameter bit WINDOW = 1'b1
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   enable,
    input  logic   in_valid,
    output logic   in_ready,
    input  cplx_t  in_data,
    input  logic   in_last,
    input  logic   in_eop,
    input  tag_t   in_tag,
    input  logic   phasor_valid,
    output logic   phasor_ready,
    input  cplx_t  phasor,
    input  index_t phasor_win_idx,
    input  logic   phasor_last,
    input  tag_t   phasor_tag,
    output logic   window_read,
    output index_t window_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  fp32_t  window_value,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   out_valid,
    input  logic   out_ready,
    output cplx_t  out_data,
    output logic   out_last,
    output logic   out_eop,
    output tag_t   out_tag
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
  assign in_ready = can_enter && phasor_valid;
  assign phasor_ready = can_enter && in_valid;
  assign fire = can_enter && in_valid && phasor_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else if (fire != pop) begin
      occupancy <= pop ? occupancy - 1'b1 : occupancy + 1'b1;
    end
  end

  assign window_read = fire;
  assign window_addr = phasor_win_idx;

  // Pipeline registers
  logic [PIPE_LAT-1:0] valid_pipe;
  ctl_t ctl_pipe[PIPE_LAT];
  cplx_t data_pipe[SCALE_LAT];
  cplx_t phasor_pipe[SCALE_LAT];
  /* verilator lint_off UNUSEDSIGNAL */
  cplx_t scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  cplx_t coeff;
  cplx_t product;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[PIPE_LAT-2:0], fire};
  end

  always_ff @(posedge clk) begin
    ctl_pipe[0] <= '{last: in_last, eop: in_eop, tag: in_tag};
    data_pipe[0] <= in_data;
    phasor_pipe[0] <= phasor;
    for (int stage = 1; stage < PIPE_LAT; stage++) ctl_pipe[stage] <= ctl_pipe[stage-1];
    for (int stage = 1; stage < SCALE_LAT; stage++) begin
      data_pipe[stage]   <= data_pipe[stage-1];
      phasor_pipe[stage] <= phasor_pipe[stage-1];
    end
  end

  // Window times phasor
  if (WINDOW) begin : g_window
    lip_cmul_real u_scale (
        .clk(clk),
        .en (1'b1),
        .x  (phasor_pipe[RAM_RD_LAT-1]),
        .w  (window_value),
        .y  (scaled)
    );
    assign coeff = scaled;
  end else begin : g_plain
    assign scaled = '0;
    assign coeff  = phasor_pipe[SCALE_LAT-1];
  end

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
  logic fifo_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fifo_in = '{ctl: ctl_pipe[PIPE_LAT-1], data: product};

  lip_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_pipe[PIPE_LAT-1]),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  assign out_data = fifo_out.data;
  assign out_last = fifo_out.ctl.last;
  assign out_eop = fifo_out.ctl.eop;
  assign out_tag = fifo_out.ctl.tag;
  assign pop = out_valid && out_ready;

endmodule
