// Spectrum store and the complex multiplies of passes R, A, W and C.
// Passes R and W write the store as beats arrive. In passes A and C each lane
// of a beat runs through its own lip_spmul_lane (window scaling, complex
// multiply, output FIFO), and a beat only enters when the FIFOs are sure to
// have room for it, so nothing in the pipeline ever waits on out.ready. The CS
// build has none of this and runs passes T and S2 in lip_spmul_cs on the same
// ports.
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

  // Seen by the bound checker in both builds
  pass_t pass_type;
  logic  mult_pass;
  logic  fire;
  logic  rd_busy;
  logic  cs_busy;

  // Passes R, A, W and C in the RD build, T and S2 of lip_spmul_cs in the CS build
  if (BUILD == BUILD_RD) begin : g_rd

    // Pass state
    logic active;
    logic flush;
    logic store_pass;
    logic [LOG2_N-1:0] index;

    // Entry
    logic rd_in_ready;
    logic pop;

    // Spectrum store
    cplx_t store_rdata;
    logic ram_en;
    logic ram_we;
    logic [LOG2_N-1:0] ram_addr;
    cplx_t ram_wdata;

    // Lanes. Both see the same valids, readies and pass, so they take the same
    // beats and their FIFOs fill and drain together, and the entry and output
    // control of lane 0 serve both.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LANES-1:0] lane_in_ready;
    logic [LANES-1:0] lane_phasor_ready;
    logic [LANES-1:0] lane_valid;
    logic [LANES-1:0] lane_last;
    logic [LANES-1:0] lane_eop;
    tag_t [LANES-1:0] lane_tag;
    /* verilator lint_on UNUSEDSIGNAL */
    cplx_t [LANES-1:0] lane_data;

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
    assign rd_in_ready = store_pass || lane_in_ready[0];
    assign phasor.ready = lane_phasor_ready[0];
    assign fire = in.valid && rd_in_ready;

    always_ff @(posedge clk) begin
      if (!rst_n || flush || start_q) begin
        index <= '0;
      end else if (fire) begin
        index <= (pass_type == PASS_A && in.last) ? '0 : index + 1'b1;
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

    // Multiply lanes
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      lip_spmul_lane #(
          .WINDOW     (1'b1),
          .PHASOR_ONLY(lane != 0)
      ) u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .flush       (flush),
          .enable      (mult_pass),
          .use_phasor  (pass_type == PASS_C),
          .in_valid    (in.valid),
          .in_ready    (lane_in_ready[lane]),
          .in_data     (in.data[lane]),
          .in_last     (in.last),
          .in_eop      (in.eop),
          .in_tag      (in.tag),
          .phasor_valid(phasor.valid),
          .phasor_ready(lane_phasor_ready[lane]),
          .phasor      (phasor.phasor[lane]),
          .phasor_last (phasor.last),
          .phasor_tag  (phasor.tag),
          .store_word  (store_rdata),
          .out_valid   (lane_valid[lane]),
          .out_ready   (out.ready),
          .out_data    (lane_data[lane]),
          .out_last    (lane_last[lane]),
          .out_eop     (lane_eop[lane]),
          .out_tag     (lane_tag[lane])
      );
    end

    assign pop = lane_valid[0] && out.ready;

    assign in.ready = rd_in_ready;
    assign out.valid = lane_valid[0];
    assign out.data = lane_data;
    assign out.last = lane_last[0];
    assign out.eop = lane_eop[0];
    assign out.tag = lane_tag[0];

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

  end

  assign busy = rd_busy || cs_busy;

endmodule
