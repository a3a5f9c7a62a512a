// Spectrum store and the complex multiplies of passes R, A, W and C.
// Passes R and W write the store as beats arrive. Passes A and C run one
// free-running pipeline (store read, window scaling, complex multiply) into an
// output FIFO, and a beat only enters when the FIFO is sure to have room for
// it, so nothing in the pipeline ever waits on out.ready. The CS build has
// none of this and runs passes T and S2 in lip_spmul_cs on the same ports.
module lip_spmul
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX,
    parameter int BUILD  = BUILD_RD
) (
    input  logic             clk,
    input  logic             rst_n,
           lip_pass_if.unit  pass,
    output logic             busy,
           lip_stream_if.snk in,
           lip_stream_if.src out,
           lip_phasor_if.snk phasor,
           lip_stream_if.snk in2,
           lip_stream_if.src out2,
           lip_stream_if.snk in3,
           lip_stream_if.src out3,
           lip_phasor_if.snk phasor1,
           lip_phasor_if.snk phasor2,
           lip_phasor_if.snk phasor3
);

  localparam int DEPTH = 1 << LOG2_N;
  localparam int LANES = 2;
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
    ctl_t ctl;
    cplx_t [LANES-1:0] data;
  } beat_t;

  // Seen by the bound checker in both builds
  pass_t pass_type;
  logic mult_pass;
  logic fire;
  logic [OCC_W-1:0] occupancy;
  logic [PIPE_LAT-1:0] valid_pipe;
  logic fifo_in_ready;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  logic rd_busy;
  logic cs_busy;

  // Passes R, A, W and C in the RD build, T and S2 of lip_spmul_cs in the CS build
  if (BUILD == BUILD_RD) begin : g_rd

    // Pass state
    logic active;
    logic flush;
    logic store_pass;
    logic [LOG2_N-1:0] index;

    // Entry
    logic rd_in_ready;
    logic can_enter;
    logic pop;

    // Pipeline
    ctl_t ctl_pipe[PIPE_LAT];
    cplx_t [LANES-1:0] data_pipe[SCALE_LAT];
    cplx_t [LANES-1:0] phasor_pipe[RAM_RD_LAT];
    logic [PIPE_LAT-1:0] is_c_pipe;
    cplx_t store_rdata;
    cplx_t store_delay[FP_MUL_LAT];
    cplx_t [LANES-1:0] scaled;
    cplx_t [LANES-1:0] coeff;
    cplx_t [LANES-1:0] product;
    logic ram_en;
    logic ram_we;
    logic [LOG2_N-1:0] ram_addr;
    cplx_t ram_wdata;

    // Output FIFO
    logic fifo_rst_n;
    beat_t fifo_in;
    beat_t fifo_out;
    logic rd_out_valid;

    // Pass control. Busy answers start and stop at once, as the sequencer
    // expects, and the rest of the unit runs from local copies of them so that
    // their fan-out stays off the sequencer register.
    logic start_q;
    logic done;

    assign done = (store_pass && fire && in.eop) || (mult_pass && pop && out.eop);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        start_q <= 1'b0;
        flush   <= 1'b0;
        rd_busy <= 1'b0;
      end else begin
        start_q <= pass.ctl.start;
        flush   <= pass.ctl.stop;
        if (pass.ctl.stop) rd_busy <= 1'b0;
        else if (pass.ctl.start) rd_busy <= pass.ctl.pass inside {PASS_R, PASS_A, PASS_W, PASS_C};
        else if (done) rd_busy <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        active <= 1'b0;
        pass_type <= PASS_NONE;
      end else if (pass.ctl.stop || flush) begin
        active <= 1'b0;
      end else if (start_q) begin
        pass_type <= pass.ctl.pass;
        active <= pass.ctl.pass inside {PASS_R, PASS_A, PASS_W, PASS_C};
      end else if (done) begin
        active <= 1'b0;
      end
    end

    assign store_pass = active && (pass_type inside {PASS_R, PASS_W});
    assign mult_pass  = active && (pass_type inside {PASS_A, PASS_C});

    // Entry of one beat
    assign can_enter  = occupancy < OCC_W'(FIFO_DEPTH);

    always_comb begin
      rd_in_ready  = 1'b0;
      phasor.ready = 1'b0;
      if (store_pass) begin
        rd_in_ready = 1'b1;
      end else if (mult_pass && pass_type == PASS_A) begin
        rd_in_ready = can_enter;
      end else if (mult_pass) begin
        rd_in_ready  = can_enter && phasor.valid;
        phasor.ready = can_enter && in.valid;
      end
    end

    assign fire = in.valid && rd_in_ready;

    always_ff @(posedge clk) begin
      if (!rst_n || flush || start_q) begin
        index <= '0;
      end else if (fire) begin
        index <= (pass_type == PASS_A && in.last) ? '0 : index + 1'b1;
      end
    end

    // Beats in the pipeline or the FIFO
    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        occupancy <= '0;
      end else if ((fire && mult_pass) != pop) begin
        occupancy <= pop ? occupancy - 1'b1 : occupancy + 1'b1;
      end
    end

    // Spectrum store
    always_comb begin
      ram_en = fire;
      ram_we = store_pass;
      ram_addr = index;
      ram_wdata = in.data[0];
      if (pass_type == PASS_R) begin
        ram_wdata.im = {~in.data[0].im[FP_W-1], in.data[0].im[FP_W-2:0]};
      end else if (pass_type == PASS_C) begin
        ram_addr = phasor.win_idx[0][LOG2_N-1:0];
      end
    end

    lip_ram_sp #(
        .WIDTH(CPLX_W),
        .DEPTH(DEPTH)
    ) u_store (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(store_rdata)
    );

    // Pipeline registers
    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        valid_pipe <= '0;
      end else begin
        valid_pipe <= {valid_pipe[PIPE_LAT-2:0], fire && mult_pass};
      end
    end

    always_ff @(posedge clk) begin
      ctl_pipe[0] <= '{last: in.last, eop: in.eop, tag: in.tag};
      data_pipe[0] <= in.data;
      phasor_pipe[0] <= phasor.phasor;
      is_c_pipe <= {is_c_pipe[PIPE_LAT-2:0], pass_type == PASS_C};
      store_delay[0] <= store_rdata;
      for (int stage = 1; stage < PIPE_LAT; stage++) ctl_pipe[stage] <= ctl_pipe[stage-1];
      for (int stage = 1; stage < SCALE_LAT; stage++) data_pipe[stage] <= data_pipe[stage-1];
      for (int stage = 1; stage < RAM_RD_LAT; stage++) phasor_pipe[stage] <= phasor_pipe[stage-1];
      for (int stage = 1; stage < FP_MUL_LAT; stage++) store_delay[stage] <= store_delay[stage-1];
    end

    // Window times phasor, or the store word as it is
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      lip_cmul_real u_scale (
          .clk(clk),
          .en (1'b1),
          .x  (phasor_pipe[RAM_RD_LAT-1][lane]),
          .w  (store_rdata.re),
          .y  (scaled[lane])
      );

      assign coeff[lane] = is_c_pipe[SCALE_LAT-1] ? scaled[lane] : store_delay[FP_MUL_LAT-1];

      lip_cmul u_mult (
          .clk(clk),
          .en (1'b1),
          .x  (data_pipe[SCALE_LAT-1][lane]),
          .w  (coeff[lane]),
          .y  (product[lane])
      );
    end

    // Output FIFO
    always_comb begin
      fifo_in.ctl  = ctl_pipe[PIPE_LAT-1];
      fifo_in.data = product;
      if (!is_c_pipe[PIPE_LAT-1]) fifo_in.data[1] = '0;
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
        .out_valid(rd_out_valid),
        .out_ready(out.ready),
        .out_data (fifo_out),
        .count    (fifo_count)
    );

    assign pop = rd_out_valid && out.ready;

    assign in.ready = rd_in_ready;
    assign out.valid = rd_out_valid;
    assign out.data = fifo_out.data;
    assign out.last = fifo_out.ctl.last;
    assign out.eop = fifo_out.ctl.eop;
    assign out.tag = fifo_out.ctl.tag;

    assign cs_busy = 1'b0;
    assign in2.ready = 1'b0;
    assign in3.ready = 1'b0;
    assign out2.valid = 1'b0;
    assign out2.data = '0;
    assign out2.last = 1'b0;
    assign out2.eop = 1'b0;
    assign out2.tag = '0;
    assign out3.valid = 1'b0;
    assign out3.data = '0;
    assign out3.last = 1'b0;
    assign out3.eop = 1'b0;
    assign out3.tag = '0;
    assign phasor1.ready = 1'b0;
    assign phasor2.ready = 1'b0;
    assign phasor3.ready = 1'b0;

  end else begin : g_cs

    cplx_t cs_out_data;

    lip_spmul_cs #(
        .LOG2_N(LOG2_N)
    ) u_cs (
        .clk      (clk),
        .rst_n    (rst_n),
        .pass     (pass),
        .busy     (cs_busy),
        .in_valid (in.valid),
        .in_ready (in.ready),
        .in_data  (in.data[0]),
        .in_last  (in.last),
        .in_eop   (in.eop),
        .in_tag   (in.tag),
        .out_valid(out.valid),
        .out_ready(out.ready),
        .out_data (cs_out_data),
        .out_last (out.last),
        .out_eop  (out.eop),
        .out_tag  (out.tag),
        .in2      (in2),
        .out2     (out2),
        .in3      (in3),
        .out3     (out3),
        .phasor1  (phasor1),
        .phasor2  (phasor2),
        .phasor3  (phasor3)
    );

    assign out.data = {CPLX_W'(0), cs_out_data};
    assign phasor.ready = 1'b0;

    assign rd_busy = 1'b0;
    assign pass_type = PASS_NONE;
    assign mult_pass = 1'b0;
    assign fire = 1'b0;
    assign occupancy = '0;
    assign valid_pipe = '0;
    assign fifo_in_ready = 1'b1;
    assign fifo_count = '0;

  end

  assign busy = rd_busy || cs_busy;

endmodule
