// Output pass writer. It takes the two inverse-FFT lines of a cell pair at
// two samples per cycle and keeps azimuth samples k with
// j = (k - AZ_START) mod N_p below N_p - L_sa. SLC samples go straight to the
// row packers. The power formats go through lip_out_power first, which sums
// the looks, and their pixels are packed at 4 or 2 bytes. Each lane packs its
// rows into 64-byte blocks, and the writer sends whole bursts once queued.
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

  localparam int BLOCK_DEPTH = 24;
  localparam int BURST_DEPTH = 16;
  localparam int UNITS_PER_BLOCK = 32;
  localparam int UNIT_W = 16;
  localparam int INDEX_W = LOG2_N;
  localparam int BLOCK_SHIFT = 6;
  localparam int LOOKS_W = 4;
  // Blocks that can still reach a lane queue after ready is sampled. SLC has
  // the beat taken and two stage registers. The power path holds 56 cycles
  // of pixels, and each run that starts or ends in them can cut a block short.
  // A lane queue must still take a whole burst of MAX_BLOCKS below the margin,
  // or no burst would ever be issued.
  localparam int SLC_MARGIN = 3;
  localparam int POWER_MARGIN = 12;

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_SETUP,
    OUT_RUN,
    OUT_DRAIN,
    OUT_STOP
  } out_state_t;

  // Element sizes in 16-bit units, as log2
  typedef enum logic [1:0] {
    SIZE_U16  = 2'd0,
    SIZE_FP32 = 2'd1,
    SIZE_CPLX = 2'd2
  } elem_size_t;

  out_state_t state;
  logic discarding;
  logic take;
  logic room;
  logic writer_idle;
  logic output_pass;
  logic power_busy;

  // Pass constants
  logic [INDEX_W:0] keep_len;
  logic [INDEX_W-1:0] index_mask;
  logic [INDEX_W-1:0] index_start;
  logic [32:0] pair_stride;
  logic [31:0] row_stride;
  logic power;
  logic u16;
  fp32_t scale;
  logic [LOOKS_W-1:0] looks_az;
  logic [LOOKS_W-1:0] looks_rg;
  logic [INDEX_W:0] valid_cells;

  // Start index split into azimuth group and position, one quotient bit a
  // cycle during setup
  logic [$clog2(INDEX_W+1)-1:0] setup_count;
  logic [INDEX_W-1:0] dividend;
  logic [INDEX_W-1:0] start_group;
  logic [2:0] split;
  logic [3:0] trial;

  // Position along the line and down the rows
  logic [INDEX_W-1:0] index;
  addr_t [1:0] row_addr;
  logic keep;
  logic run_end;

  // Azimuth groups
  logic [INDEX_W-1:0] group;
  logic [2:0] position;
  logic wrapped;
  logic [INDEX_W:0] group_first;
  logic group_ok;
  logic group_last;
  logic straddle;
  logic launch;

  // Range groups of the current line, lane 0 cell 2cp and lane 1 cell 2cp + 1
  logic parity;
  logic [INDEX_W:0] line_cell;
  logic [2:0] cell_pos0;
  logic [2:0] cell_pos1;
  logic [2:0] next_pos0;
  logic [2:0] next_pos1;
  addr_t [1:0] look_row;
  addr_t [1:0] look_row_next;
  addr_t [1:0][1:0] look_row_line;
  logic [1:0] first;
  logic [1:0] emit;

  // Stage 1
  logic stage_valid;
  cplx_t [1:0] stage_data;
  logic [2:0] stage_position;
  logic stage_run_end;
  addr_t [1:0] stage_block_addr;

  logic stage_power;
  logic [2:0] stage_group_pos;
  logic stage_hold;
  logic stage_launch;
  logic stage_merge;
  logic [INDEX_W-1:0] stage_group;
  logic stage_group_end;
  logic stage_parity;
  logic [1:0] stage_first;
  logic [1:0] stage_emit;
  logic stage_carry;

  // Power pixels
  logic [1:0] pixel_valid;
  logic [1:0][FP_W-1:0] pixel_value;
  logic [INDEX_W-1:0] pixel_group;
  logic pixel_run_end;
  logic pixel_parity;

  // Packer inputs
  logic [1:0] pack_valid;
  logic [1:0][CPLX_W-1:0] pack_data;
  elem_size_t pack_size;
  logic [1:0][4:0] pack_position;
  logic [1:0] pack_run_end;
  addr_t [1:0] pack_block_addr;

  logic [1:0] block_valid;
  logic [1:0][UNITS_PER_BLOCK-1:0][UNIT_W-1:0] block_data;
  logic [1:0][UNITS_PER_BLOCK-1:0] block_strobe;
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
      state <= output_pass ? OUT_SETUP : OUT_IDLE;
      discarding <= 1'b0;
    end else if (pass.ctl.stop && state != OUT_IDLE) begin
      state <= OUT_STOP;
      discarding <= 1'b1;
    end else begin
      case (state)
        OUT_SETUP: if (setup_count == '0) state <= OUT_RUN;
        OUT_RUN:   if (take && in.eop) state <= OUT_DRAIN;
        OUT_DRAIN, OUT_STOP:
        if (!stage_valid && !stage_power && !power_busy && pack_valid == '0 && writer_idle) begin
          state <= OUT_IDLE;
        end
        default:   ;
      endcase
    end
  end

  assign busy = state != OUT_IDLE;

  // Blocks still on their way after ready is sampled need room
  always_comb begin
    int margin;
    margin = power ? POWER_MARGIN : SLC_MARGIN;
    room   = 1'b1;
    for (int lane = 0; lane < 2; lane++) begin
      if (int'(block_count[lane]) > BLOCK_DEPTH - margin ||
          int'(burst_count[lane]) > BURST_DEPTH - margin) begin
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
      row_stride <= pass.ctl.prm.out_stride;
      power <= pass.ctl.prm.out_fmt != FMT_SLC;
      u16 <= pass.ctl.prm.out_fmt == FMT_POWER_U16;
      scale <= pass.ctl.prm.out_scale;
      looks_az <= LOOKS_W'(pass.ctl.prm.looks_az_m1) + LOOKS_W'(1);
      looks_rg <= LOOKS_W'(pass.ctl.prm.looks_rg_m1) + LOOKS_W'(1);
      valid_cells <= (INDEX_W + 1)'((1 << pass.ctl.prm.log2_nr) - int'(pass.ctl.prm.chirp_len));
    end
  end

  // Setup: divide the start index by L_a
  assign trial = {split, dividend[INDEX_W-1]};

  always_ff @(posedge clk) begin
    if (pass.ctl.start) begin
      setup_count <= ($clog2(INDEX_W + 1))'(INDEX_W);
      dividend <= INDEX_W'((1 << pass.ctl.prm.log2_np) - int'(pass.ctl.prm.az_start))
          & INDEX_W'((1 << pass.ctl.prm.log2_np) - 1);
      start_group <= '0;
      split <= '0;
    end else if (state == OUT_SETUP && setup_count != '0) begin
      setup_count <= setup_count - 1'b1;
      dividend <= dividend << 1;
      if (trial >= looks_az) begin
        split <= 3'(trial - looks_az);
        start_group <= {start_group[INDEX_W-2:0], 1'b1};
      end else begin
        split <= trial[2:0];
        start_group <= {start_group[INDEX_W-2:0], 1'b0};
      end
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

  // Azimuth group of the sample. The group that holds index_start - 1 and
  // index_start (when L_a does not divide index_start) is split by the line
  // start, so it ends on the line's last beat.
  assign group_first = {1'b0, index} - (INDEX_W + 1)'(position);
  assign group_ok = group_first + (INDEX_W + 1)'(looks_az) <= keep_len;
  assign group_last = group_first + (INDEX_W + 1)'({looks_az, 1'b0}) > keep_len;
  assign straddle = split != '0 && group == start_group;
  assign launch = group_ok && (straddle ? wrapped && position == split - 3'd1
                                        : 4'(position) == looks_az - 4'd1);

  always_ff @(posedge clk) begin
    if (state == OUT_SETUP) begin
      group <= start_group;
      position <= split;
      wrapped <= 1'b0;
    end else if (take) begin
      if (in.last) begin
        group <= start_group;
        position <= split;
        wrapped <= 1'b0;
      end else if (index == index_mask) begin
        group <= '0;
        position <= '0;
        wrapped <= 1'b1;
      end else if (4'(position) == looks_az - 4'd1) begin
        group <= group + 1'b1;
        position <= '0;
      end else begin
        position <= position + 3'd1;
      end
    end
  end

  // Range groups. cell_pos is the cell's place in its group of L_r cells,
  // and look_row the row address of the group of each lane.
  assign next_pos0 = (4'(cell_pos1) == looks_rg - 4'd1) ? 3'd0 : cell_pos1 + 3'd1;
  assign next_pos1 = (4'(next_pos0) == looks_rg - 4'd1) ? 3'd0 : next_pos0 + 3'd1;
  assign first = {cell_pos1 == '0, cell_pos0 == '0};

  always_comb begin
    logic [INDEX_W:0] start0;
    logic [INDEX_W:0] start1;
    start0  = line_cell - (INDEX_W + 1)'(cell_pos0);
    start1  = line_cell + (INDEX_W + 1)'(1) - (INDEX_W + 1)'(cell_pos1);
    emit[0] = first[1] && start0 + (INDEX_W + 1)'(looks_rg) <= valid_cells;
    emit[1] = next_pos0 == '0 && start1 + (INDEX_W + 1)'(looks_rg) <= valid_cells;
  end

  always_ff @(posedge clk) begin
    if (pass.ctl.start) begin
      parity <= 1'b0;
      line_cell <= '0;
      cell_pos0 <= '0;
      cell_pos1 <= (pass.ctl.prm.looks_rg_m1 == '0) ? 3'd0 : 3'd1;
      look_row[0] <= pass.ctl.prm.out_base;
      look_row[1] <= (pass.ctl.prm.looks_rg_m1 == '0) ?
          pass.ctl.prm.out_base + AXI_ADDR_W'(pass.ctl.prm.out_stride) : pass.ctl.prm.out_base;
    end else if (take && in.last) begin
      parity <= !parity;
      line_cell <= line_cell + (INDEX_W + 1)'(2);
      cell_pos0 <= next_pos0;
      cell_pos1 <= next_pos1;
      look_row <= look_row_next;
    end
  end

  // A lane's next row is one stride further for each of its next two cells
  // that starts a group
  function automatic addr_t rows_ahead(logic first_start, logic second_start);
    if (first_start && second_start) return AXI_ADDR_W'(pair_stride);
    if (first_start || second_start) return AXI_ADDR_W'(row_stride);
    return '0;
  endfunction

  assign look_row_next[0] = look_row[0] + rows_ahead(first[1], next_pos0 == '0);
  assign look_row_next[1] = look_row[1] + rows_ahead(next_pos0 == '0, next_pos1 == '0);

  // Row addresses of the two lines that can be in the power path at once.
  // A pixel leaves it 54 cycles after its last sample, and a line is 256
  // beats or more.
  always_ff @(posedge clk) begin
    if (state == OUT_SETUP) begin
      look_row_line[0] <= look_row;
    end else if (take && in.last) begin
      look_row_line[!parity] <= look_row_next;
    end
  end

  // Stage 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid   <= 1'b0;
      stage_power   <= 1'b0;
      evt.nonfinite <= '0;
    end else begin
      stage_valid   <= take && keep && !power;
      stage_power   <= take && keep && power;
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
      stage_group_pos <= position;
      stage_hold <= straddle && !wrapped;
      stage_launch <= launch;
      stage_merge <= straddle && wrapped;
      stage_group <= group;
      stage_group_end <= group_last || in.last;
      stage_parity <= parity;
      stage_first <= first;
      stage_emit <= emit;
      stage_carry <= next_pos0 != '0;
    end
  end

  function automatic logic nonfinite(cplx_t value);
    return (value.re[30:23] == '1) || (value.im[30:23] == '1);
  endfunction

  // Power path
  lip_out_power #(
      .LOG2_N(LOG2_N)
  ) u_power (
      .clk(clk),
      .rst_n(rst_n),
      .flush(state == OUT_STOP),
      .looks_az(looks_az),
      .split(split),
      .scale(scale),
      .u16(u16),
      .in_valid(stage_power),
      .in_data(stage_data),
      .in_position(stage_group_pos),
      .in_hold(stage_hold),
      .in_launch(stage_launch),
      .in_merge(stage_merge),
      .in_group(stage_group),
      .in_run_end(stage_group_end),
      .in_parity(stage_parity),
      .in_first(stage_first),
      .in_emit(stage_emit),
      .in_carry(stage_carry),
      .out_valid(pixel_valid),
      .out_value(pixel_value),
      .out_group(pixel_group),
      .out_run_end(pixel_run_end),
      .out_parity(pixel_parity),
      .out_sat(evt.out_sat),
      .busy(power_busy)
  );

  // Packer inputs, SLC samples or power pixels
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pack_valid <= '0;
    end else if (state == OUT_STOP) begin
      pack_valid <= '0;
    end else begin
      pack_valid <= power ? pixel_valid : {2{stage_valid}};
    end
  end

  always_ff @(posedge clk) begin
    pack_size <= !power ? SIZE_CPLX : u16 ? SIZE_U16 : SIZE_FP32;
    for (int lane = 0; lane < 2; lane++) begin
      if (!power) begin
        pack_data[lane] <= stage_data[lane];
        pack_position[lane] <= {stage_position, 2'b00};
        pack_run_end[lane] <= stage_run_end;
        pack_block_addr[lane] <= stage_block_addr[lane];
      end else if (u16) begin
        pack_data[lane] <= CPLX_W'(pixel_value[lane][15:0]);
        pack_position[lane] <= pixel_group[4:0];
        pack_run_end[lane] <= pixel_run_end;
        pack_block_addr[lane] <= look_row_line[pixel_parity][lane]
            + AXI_ADDR_W'({pixel_group[INDEX_W-1:5], BLOCK_SHIFT'(0)});
      end else begin
        pack_data[lane] <= CPLX_W'(pixel_value[lane]);
        pack_position[lane] <= {pixel_group[3:0], 1'b0};
        pack_run_end[lane] <= pixel_run_end;
        pack_block_addr[lane] <= look_row_line[pixel_parity][lane]
            + AXI_ADDR_W'({pixel_group[INDEX_W-1:4], BLOCK_SHIFT'(0)});
      end
    end
  end

  // Row packers
  for (genvar lane = 0; lane < 2; lane++) begin : g_pack
    lip_out_pack #(
        .UNITS_PER_BLOCK(UNITS_PER_BLOCK),
        .UNIT_W(UNIT_W)
    ) u_pack (
        .clk(clk),
        .rst_n(rst_n),
        .clear(state == OUT_STOP),
        .sample_valid(pack_valid[lane] && state != OUT_STOP),
        .sample(pack_data[lane]),
        .size(pack_size),
        .position(pack_position[lane]),
        .run_end(pack_run_end[lane]),
        .block_addr(pack_block_addr[lane]),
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
      .SAMPLES_PER_BLOCK(UNITS_PER_BLOCK),
      .ELEM_W(UNIT_W)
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
