// Output pass writer. It takes the two inverse-FFT lines of a cell pair at
// two samples per cycle, keeps azimuth samples k with
// j = (k - AZ_START) mod N_p below N_p - L_sa, and writes sample j of cell r
// to out base + r * OUT_STRIDE + j * 8. Each lane packs its row into 64-byte
// blocks, and the writer sends whole bursts once they are queued.
module lip_out
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    lip_pass_if.unit pass,
    output logic busy,
    lip_stream_if.snk in,
    lip_wr_if.src wr,
    lip_evt_if.out evt
);

  localparam int BLOCK_DEPTH = 16;
  localparam int BURST_DEPTH = 8;
  localparam int SAMPLES_PER_BLOCK = 8;
  localparam int INDEX_W = LOG2_N;
  localparam int BLOCK_SHIFT = 6;

  typedef enum logic [1:0] {
    OUT_IDLE,
    OUT_RUN,
    OUT_DRAIN,
    OUT_STOP
  } out_state_t;

  out_state_t state;
  logic discarding;
  logic take;
  logic room;
  logic writer_idle;
  logic output_pass;

  // Pass constants
  logic [INDEX_W:0] keep_len;
  logic [INDEX_W-1:0] index_mask;
  logic [INDEX_W-1:0] index_start;
  logic [32:0] pair_stride;

  // Position along the line and down the rows
  logic [INDEX_W-1:0] index;
  addr_t [1:0] row_addr;
  logic keep;
  logic run_end;

  // Stage 1
  logic stage_valid;
  cplx_t [1:0] stage_data;
  logic [2:0] stage_position;
  logic stage_run_end;
  addr_t [1:0] stage_block_addr;

  logic [1:0] block_valid;
  logic [1:0][SAMPLES_PER_BLOCK-1:0][CPLX_W-1:0] block_data;
  logic [1:0][SAMPLES_PER_BLOCK-1:0] block_strobe;
  logic [1:0] burst_valid;
  addr_t [1:0] burst_addr;
  axi_len_t [1:0] burst_len;
  logic [1:0][$clog2(BLOCK_DEPTH+1)-1:0] block_count;
  logic [1:0][$clog2(BURST_DEPTH+1)-1:0] burst_count;

  assign output_pass = (pass.ctl.pass == PASS_D) || (pass.ctl.pass == PASS_S3);

  // Pass control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= OUT_IDLE;
      discarding <= 1'b0;
    end else if (pass.ctl.start) begin
      state <= output_pass ? OUT_RUN : OUT_IDLE;
      discarding <= 1'b0;
    end else if (pass.ctl.stop && state != OUT_IDLE) begin
      state <= OUT_STOP;
      discarding <= 1'b1;
    end else begin
      case (state)
        OUT_RUN: if (take && in.eop) state <= OUT_DRAIN;
        OUT_DRAIN, OUT_STOP: if (!stage_valid && writer_idle) state <= OUT_IDLE;
        default: ;
      endcase
    end
  end

  assign busy = state != OUT_IDLE;

  // Two blocks can still arrive from stage 1 after ready is sampled
  always_comb begin
    room = 1'b1;
    for (int lane = 0; lane < 2; lane++) begin
      if (int'(block_count[lane]) > BLOCK_DEPTH - 2 || int'(burst_count[lane]) > BURST_DEPTH - 2)
      begin
        room = 1'b0;
      end
    end
  end

  assign in.ready = discarding || (state == OUT_RUN && room);
  assign take = in.valid && in.ready && !discarding;

  // Pass constants, from the start cycle
  always_ff @(posedge clk) begin
    if (pass.ctl.start) begin
      index_mask <= INDEX_W'((1 << pass.ctl.prm.log2_np) - 1);
      keep_len <= (INDEX_W + 1)'((1 << pass.ctl.prm.log2_np) - int'(pass.ctl.prm.aperture));
      index_start <= INDEX_W'((1 << pass.ctl.prm.log2_np) - int'(pass.ctl.prm.az_start))
          & INDEX_W'((1 << pass.ctl.prm.log2_np) - 1);
      pair_stride <= {pass.ctl.prm.out_stride, 1'b0};
    end
  end

  // Line position
  assign keep = {1'b0, index} < keep_len;
  assign run_end = keep && ({1'b0, index} == keep_len - 1'b1 || in.last);

  always_ff @(posedge clk) begin
    if (pass.ctl.start) begin
      index <= INDEX_W'((1 << pass.ctl.prm.log2_np) - int'(pass.ctl.prm.az_start))
          & INDEX_W'((1 << pass.ctl.prm.log2_np) - 1);
      row_addr[0] <= pass.ctl.prm.out_base;
      row_addr[1] <= pass.ctl.prm.out_base + AXI_ADDR_W'(pass.ctl.prm.out_stride);
    end else if (take) begin
      if (in.last) begin
        index <= index_start;
        row_addr[0] <= row_addr[0] + AXI_ADDR_W'(pair_stride);
        row_addr[1] <= row_addr[1] + AXI_ADDR_W'(pair_stride);
      end else begin
        index <= (index + 1'b1) & index_mask;
      end
    end
  end

  // Stage 1. Only SLC is built, so the samples pass unchanged, submission
  // rejects the power formats and nothing saturates.
  assign evt.out_sat = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid   <= 1'b0;
      evt.nonfinite <= '0;
    end else begin
      stage_valid   <= take && keep;
      evt.nonfinite <= (take && keep) ? 2'(nonfinite(in.data[0])) + 2'(nonfinite(in.data[1])) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      stage_data <= in.data;
      stage_position <= index[2:0];
      stage_run_end <= run_end;
      for (int lane = 0; lane < 2; lane++) begin
        stage_block_addr[lane] <= row_addr[lane]
            + AXI_ADDR_W'({index[INDEX_W-1:3], BLOCK_SHIFT'(0)});
      end
    end
  end

  function automatic logic nonfinite(cplx_t value);
    return (value.re[30:23] == '1) || (value.im[30:23] == '1);
  endfunction

  // Row packers
  for (genvar lane = 0; lane < 2; lane++) begin : g_pack
    lip_out_pack #(
        .SAMPLES_PER_BLOCK(SAMPLES_PER_BLOCK)
    ) u_pack (
        .clk(clk),
        .rst_n(rst_n),
        .clear(state == OUT_STOP),
        .sample_valid(stage_valid && state != OUT_STOP),
        .sample(stage_data[lane]),
        .position(stage_position),
        .run_end(stage_run_end),
        .block_addr(stage_block_addr[lane]),
        .block_valid(block_valid[lane]),
        .block_data(block_data[lane]),
        .block_strobe(block_strobe[lane]),
        .burst_valid(burst_valid[lane]),
        .burst_addr(burst_addr[lane]),
        .burst_len(burst_len[lane])
    );
  end

  lip_out_wr #(
      .BLOCK_DEPTH(BLOCK_DEPTH),
      .BURST_DEPTH(BURST_DEPTH),
      .SAMPLES_PER_BLOCK(SAMPLES_PER_BLOCK)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .flush(state == OUT_STOP),
      .block_valid(block_valid),
      .block_data(block_data),
      .block_strobe(block_strobe),
      .burst_valid(burst_valid),
      .burst_addr(burst_addr),
      .burst_len(burst_len),
      .block_count(block_count),
      .burst_count(burst_count),
      .idle(writer_idle),
      .wr(wr)
  );

endmodule
