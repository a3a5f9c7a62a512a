// Phase generator. In pass R it runs the exact chirp recurrence, turns each
// phase into a phasor and scales it by the range window (or forwards the
// replica), then pads the line with zeros to N_r. In pass C one geometry
// engine works through the bins of the next group while the current group
// streams, and two phase recurrences per beat feed two sincos lanes in the
// data's group order, while lip_phgen_shift sends each line's RCMC shift
// ahead of it. Beats enter the pipeline only with room in the FIFO. The CS
// build has only the pass S2 phases of lip_phgen_cs, on their own ports.
module lip_phgen
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX,
    parameter int BUILD  = BUILD_RD
) (
    input  logic             clk,
    input  logic             rst_n,
           lip_pass_if.unit  pass,
    output logic             busy,
           lip_stream_if.snk table_in,
           lip_stream_if.src chirp,
           lip_phasor_if.src phasor,
           lip_shift_if.src  shift,
           lip_phasor_if.src phasor1,
           lip_phasor_if.src phasor2,
           lip_phasor_if.src phasor3
);

  localparam int LANES = 2;
  localparam int BINS = 4;
  localparam int SINCOS_LAT = 22;
  localparam int HEAD_LAT = 1 + SINCOS_LAT;
  localparam int PIPE_LAT = HEAD_LAT + FP_MUL_LAT;
  localparam int FIFO_DEPTH = PIPE_LAT + 4;
  localparam int OCC_W = $clog2(FIFO_DEPTH + 1);
  localparam int MUL_LAT = 3;
  localparam int GROUP_W = LOG2_N - 1;
  localparam int GEO_USED = 11;

  typedef struct packed {
    cplx_t sample;
    logic pad;
    index_t win_idx;
    logic last;
    logic eop;
    tag_t tag;
  } ctl_t;

  typedef struct packed {
    cplx_t [LANES-1:0] data;
    index_t win_idx;
    logic last;
    logic eop;
    tag_t tag;
  } beat_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SETUP,
    ST_RUN
  } state_t;

  // Seen by the bound checker in both builds
  logic unit_rst_n;
  logic [OCC_W-1:0] occupancy;
  logic [1:0] bank_full;
  logic geo_start;
  logic geo_done;
  logic geo_running;
  index_t geo_bin_number;
  logic geo_bank;
  logic [PIPE_LAT-2:0] valid_pipe;
  logic fifo_in_ready;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;
  logic rd_busy;
  logic cs_busy;

  // Passes R and C in the RD build, the S2 phases of lip_phgen_cs in the CS build
  if (BUILD == BUILD_RD) begin : g_rd

    // Pass state
    state_t state;
    pass_t pass_type;
    logic flush;
    logic replica;
    count_t line_len;
    count_t chirp_len;
    log2n_t log2_np;
    logic [GEO_USED-1:0][31:0] geo;
    logic [2:0] setup_step;
    logic run_r;
    logic run_c;
    logic pop;
    beat_t out_beat;

    // Pass control. Busy answers start and stop at once, as the sequencer
    // expects, and the rest of the unit runs from local copies of them so that
    // their fan-out stays off the sequencer register.
    logic start_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        start_q <= 1'b0;
        flush   <= 1'b0;
        rd_busy <= 1'b0;
      end else begin
        start_q <= pass.ctl.start;
        flush   <= pass.ctl.stop;
        if (pass.ctl.stop) rd_busy <= 1'b0;
        else if (pass.ctl.start) rd_busy <= pass.ctl.pass inside {PASS_R, PASS_C};
        else if (pop && out_beat.eop) rd_busy <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state <= ST_IDLE;
        pass_type <= PASS_NONE;
        setup_step <= '0;
      end else if (pass.ctl.stop || flush) begin
        state <= ST_IDLE;
      end else if (start_q) begin
        pass_type <= pass.ctl.pass;
        setup_step <= '0;
        state <= (pass.ctl.pass inside {PASS_R, PASS_C}) ? ST_SETUP : ST_IDLE;
      end else begin
        if (state == ST_SETUP) begin
          setup_step <= setup_step + 1'b1;
          if (setup_step == 3'(MUL_LAT + 2)) state <= ST_RUN;
        end
        if (pop && out_beat.eop) state <= ST_IDLE;
      end
    end

    always_ff @(posedge clk) begin
      if (start_q) begin
        replica <= pass.ctl.prm.replica;
        line_len <= count_t'(1) << pass.ctl.prm.log2_nr;
        chirp_len <= count_t'(pass.ctl.prm.chirp_len);
        log2_np <= pass.ctl.prm.log2_np;
        geo <= pass.ctl.prm.geo[GEO_USED-1:0];
      end
    end

    assign unit_rst_n = rst_n && !flush;
    assign run_r = state == ST_RUN && pass_type == PASS_R;
    assign run_c = state == ST_RUN && pass_type == PASS_C;

    // Entry
    logic can_enter;
    logic fire;
    logic fire_r;
    logic fire_c;

    assign can_enter = occupancy < OCC_W'(FIFO_DEPTH);

    always_ff @(posedge clk) begin
      if (!unit_rst_n) begin
        occupancy <= '0;
      end else if (fire != pop) begin
        occupancy <= pop ? occupancy - 1'b1 : occupancy + 1'b1;
      end
    end

    // Chirp recurrence
    logic [63:0] chirp_a;
    logic [63:0] chirp_phase;
    logic [63:0] chirp_step;
    logic [24:0] chirp_square;
    logic [24:0] chirp_span;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [88:0] start_phase_full;
    logic [88:0] start_step_full;
    /* verilator lint_on UNUSEDSIGNAL */
    count_t sample;
    logic line_done;
    logic in_chirp;
    logic line_end;

    assign chirp_a = {geo[1], geo[0]};
    // Registered so that the square and the multiplier tiles are not in one stage
    always_ff @(posedge clk) begin
      chirp_square <= 25'((32'(chirp_len) * 32'(chirp_len)) >> 2);
      chirp_span   <= 25'(chirp_len - 1'b1);
    end

    lip_phgen_mul #(
        .A_W(64),
        .B_W(25)
    ) u_mul_start_phase (
        .clk (clk),
        .a   (chirp_a),
        .b   (chirp_square),
        .prod(start_phase_full)
    );

    lip_phgen_mul #(
        .A_W(64),
        .B_W(25)
    ) u_mul_start_step (
        .clk (clk),
        .a   (chirp_a),
        .b   (chirp_span),
        .prod(start_step_full)
    );

    assign in_chirp = sample < chirp_len;
    assign line_end = sample == line_len - 1'b1;
    assign table_in.ready = run_r && can_enter && in_chirp && !line_done;
    assign fire_r = run_r && can_enter && !line_done && (!in_chirp || table_in.valid);

    always_ff @(posedge clk) begin
      if (!unit_rst_n) begin
        line_done <= 1'b1;
      end else if (state == ST_SETUP) begin
        sample <= '0;
        line_done <= 1'b0;
        chirp_phase <= start_phase_full[63:0];
        chirp_step <= 64'(~start_step_full[63:0]) + 64'd1;
      end else if (fire_r) begin
        sample <= sample + 1'b1;
        line_done <= line_end;
        chirp_phase <= chirp_phase + chirp_step;
        chirp_step <= chirp_step + {chirp_a[62:0], 1'b0};
      end
    end

    // Geometry engine, one bin at a time
    logic [GROUP_W-1:0] groups;
    logic [GROUP_W-1:0] geo_group;
    logic [1:0] geo_bin;
    index_t geo_win_idx;
    logic [63:0] geo_phase_start;
    logic [63:0] geo_phase_slope;
    logic [95:0] geo_shift_start;
    logic [63:0] geo_shift_slope;
    // Only the CS engine takes x and D
    /* verilator lint_off UNUSEDSIGNAL */
    logic [63:0] geo_x;
    logic [64:0] geo_root;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [1:0] shift_full;
    index_t bank_win_idx[2][BINS];
    logic [63:0] bank_phase_start[2][BINS];
    logic [63:0] bank_phase_slope[2][BINS];

    assign groups = GROUP_W'((1 << log2_np) >> 2);
    assign geo_bank = geo_group[0];
    assign geo_bin_number = index_t'({geo_group, geo_bin});
    assign geo_start = run_c && !geo_running && geo_group != groups && !bank_full[geo_group[0]] &&
        !shift_full[geo_group[0]];

    // The bin number moves only on done, so the engine may sample it in any
    // cycle of its run
    lip_phgen_geo u_geo (
        .clk        (clk),
        .rst_n      (unit_rst_n),
        .start      (geo_start),
        .bin        (geo_bin_number),
        .log2_np    (log2_np),
        .beta       (geo[2]),
        .dc_frac    (geo[3]),
        .dc_ambig   (geo[4][7:0]),
        .phase0     ({geo[6], geo[5]}),
        .phase1     ({geo[8], geo[7]}),
        .cell0      ({geo[10], geo[9]}),
        .done       (geo_done),
        .win_idx    (geo_win_idx),
        .phase_start(geo_phase_start),
        .phase_slope(geo_phase_slope),
        .shift_start(geo_shift_start),
        .shift_slope(geo_shift_slope),
        .x_out      (geo_x),
        .root_out   (geo_root)
    );

    lip_phgen_shift #(
        .GROUP_W(GROUP_W)
    ) u_shift (
        .clk       (clk),
        .rst_n     (unit_rst_n),
        .clear     (state == ST_SETUP),
        .store     (geo_done),
        .store_bank(geo_group[0]),
        .store_bin (geo_bin),
        .start     (geo_shift_start),
        .slope     (geo_shift_slope),
        .bank_full (shift_full),
        .shift     (shift)
    );

    // Group streaming
    logic [GROUP_W-1:0] group;
    logic [GROUP_W-1:0] group_next;
    logic [GROUP_W-1:0] pair;
    logic [GROUP_W-1:0] last_pair;
    logic [1:0] bin_sel;
    logic loaded;
    logic load_group;
    logic load_bank;
    logic group_end;
    logic [63:0] bin_phase[BINS];
    logic [63:0] bin_slope[BINS];
    index_t bin_win_idx[BINS];

    // The line length is fixed during a pass, so the last pair is registered
    // to keep the subtractions off the load enable
    always_ff @(posedge clk) last_pair <= GROUP_W'((line_len - chirp_len) >> 1) - 1'b1;

    // The next group loads with the last beat of the current one, so groups
    // follow back to back whenever the engines are ahead
    assign group_next = group + 1'b1;
    assign group_end = bin_sel == 2'd3 && pair == last_pair;
    assign fire_c = run_c && loaded && can_enter;
    assign load_bank = loaded ? group_next[0] : group[0];
    assign load_group = run_c && bank_full[load_bank] &&
        (loaded ? fire_c && group_end && group_next != groups : group != groups);

    always_ff @(posedge clk) begin
      if (!unit_rst_n || state == ST_SETUP) begin
        geo_group <= '0;
        geo_bin <= '0;
        geo_running <= 1'b0;
        bank_full <= '0;
        group <= '0;
        pair <= '0;
        bin_sel <= '0;
        loaded <= 1'b0;
      end else begin
        if (geo_start) geo_running <= 1'b1;
        if (geo_done) begin
          geo_running <= 1'b0;
          geo_bin <= geo_bin + 1'b1;
          if (geo_bin == 2'(BINS - 1)) begin
            geo_group <= geo_group + 1'b1;
            bank_full[geo_group[0]] <= 1'b1;
          end
        end
        if (fire_c) begin
          bin_sel <= bin_sel + 1'b1;
          if (bin_sel == 2'd3) pair <= group_end ? '0 : pair + 1'b1;
          if (group_end) begin
            loaded <= 1'b0;
            group  <= group_next;
          end
        end
        if (load_group) begin
          loaded <= 1'b1;
          bank_full[load_bank] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (geo_done) begin
        bank_win_idx[geo_group[0]][geo_bin] <= geo_win_idx;
        bank_phase_start[geo_group[0]][geo_bin] <= geo_phase_start;
        bank_phase_slope[geo_group[0]][geo_bin] <= geo_phase_slope;
      end
    end

    // The bins of a group take turns, so their registers rotate and entry 0 is
    // always the bin of the next beat, which keeps a mux off the 64-bit adds.
    always_ff @(posedge clk) begin
      if (load_group) begin
        for (int bin = 0; bin < BINS; bin++) begin
          bin_phase[bin]   <= bank_phase_start[load_bank][bin];
          bin_slope[bin]   <= bank_phase_slope[load_bank][bin];
          bin_win_idx[bin] <= bank_win_idx[load_bank][bin];
        end
      end else if (fire_c) begin
        for (int bin = 0; bin < BINS - 1; bin++) begin
          bin_phase[bin]   <= bin_phase[bin+1];
          bin_slope[bin]   <= bin_slope[bin+1];
          bin_win_idx[bin] <= bin_win_idx[bin+1];
        end
        bin_phase[BINS-1]   <= bin_phase[0] + {bin_slope[0][62:0], 1'b0};
        bin_slope[BINS-1]   <= bin_slope[0];
        bin_win_idx[BINS-1] <= bin_win_idx[0];
      end
    end

    // Phases of the two lanes
    assign fire = fire_r || fire_c;

    logic [LANES-1:0][31:0] lane_phase_q;
    ctl_t ctl_q;
    logic valid_q;

    always_ff @(posedge clk) begin
      if (!unit_rst_n) valid_q <= 1'b0;
      else valid_q <= fire;
    end

    always_ff @(posedge clk) begin
      if (pass_type == PASS_R) begin
        lane_phase_q[0] <= chirp_phase[63:32];
        lane_phase_q[1] <= chirp_phase[63:32];
        ctl_q <= '{
            sample : table_in.data[0],
            pad: !in_chirp,
            win_idx: '0,
            last: line_end,
            eop: line_end,
            tag: '0
        };
      end else begin
        lane_phase_q[0] <= bin_phase[0][63:32];
        lane_phase_q[1] <= 32'((bin_phase[0] + bin_slope[0]) >> 32);
        ctl_q <= '{
            sample : '0,
            pad: 1'b0,
            win_idx: bin_win_idx[0],
            last: group_end,
            eop: group_end && group == groups - 1'b1,
            tag: {group[5:0], bin_sel}
        };
      end
    end

    // Sincos lanes
    cplx_t [LANES-1:0] lane_phasor;

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      lip_phgen_sincos u_sincos (
          .clk   (clk),
          .phase (lane_phase_q[lane]),
          .phasor(lane_phasor[lane])
      );
    end

    // Window scaling and padding
    ctl_t ctl_head;
    ctl_t ctl_tail;
    cplx_t [LANES-1:0] phasor_tail;
    cplx_t scaled;
    logic is_r_tail;
    logic replica_tail;
    beat_t fifo_in;

    lip_delay #(
        .WIDTH ($bits(ctl_t)),
        .LENGTH(SINCOS_LAT)
    ) u_delay_head (
        .clk(clk),
        .in (ctl_q),
        .out(ctl_head)
    );

    lip_cmul_real u_window (
        .clk(clk),
        .en (1'b1),
        .x  (lane_phasor[0]),
        .w  (ctl_head.sample.re),
        .y  (scaled)
    );

    lip_delay #(
        .WIDTH ($bits(ctl_t) + LANES * CPLX_W),
        .LENGTH(FP_MUL_LAT)
    ) u_delay_tail (
        .clk(clk),
        .in ({ctl_head, lane_phasor}),
        .out({ctl_tail, phasor_tail})
    );

    always_ff @(posedge clk) begin
      if (!unit_rst_n) valid_pipe <= '0;
      else valid_pipe <= {valid_pipe[PIPE_LAT-3:0], valid_q};
    end

    assign is_r_tail = pass_type == PASS_R;
    assign replica_tail = replica;

    always_comb begin
      fifo_in.data = phasor_tail;
      fifo_in.win_idx = ctl_tail.win_idx;
      fifo_in.last = ctl_tail.last;
      fifo_in.eop = ctl_tail.eop;
      fifo_in.tag = ctl_tail.tag;
      if (is_r_tail) begin
        fifo_in.data[1] = '0;
        if (ctl_tail.pad) fifo_in.data[0] = '0;
        else if (replica_tail) fifo_in.data[0] = ctl_tail.sample;
        else fifo_in.data[0] = scaled;
      end
    end

    // Output FIFO, shared by the chirp and phasor ports
    logic out_valid;
    logic out_ready;

    lip_fifo #(
        .WIDTH($bits(beat_t)),
        .DEPTH(FIFO_DEPTH),
        .RAM_BITS(8192)
    ) u_out_fifo (
        .clk      (clk),
        .rst_n    (unit_rst_n),
        .in_valid (valid_pipe[PIPE_LAT-2]),
        .in_ready (fifo_in_ready),
        .in_data  (fifo_in),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_beat),
        .count    (fifo_count)
    );

    assign out_ready = (pass_type == PASS_R) ? chirp.ready : phasor.ready;
    assign pop = out_valid && out_ready;

    assign chirp.valid = out_valid && pass_type == PASS_R;
    assign chirp.data = out_beat.data[0];
    assign chirp.last = out_beat.last;
    assign chirp.eop = out_beat.eop;
    assign chirp.tag = out_beat.tag;

    assign phasor.valid = out_valid && pass_type == PASS_C;
    assign phasor.phasor = out_beat.data;
    assign phasor.win_idx = {out_beat.win_idx, out_beat.win_idx};
    assign phasor.last = out_beat.last;
    assign phasor.tag = out_beat.tag;

    assign cs_busy = 1'b0;
    assign phasor1.valid = 1'b0;
    assign phasor1.phasor = '0;
    assign phasor1.win_idx = '0;
    assign phasor1.last = 1'b0;
    assign phasor1.tag = '0;
    assign phasor2.valid = 1'b0;
    assign phasor2.phasor = '0;
    assign phasor2.win_idx = '0;
    assign phasor2.last = 1'b0;
    assign phasor2.tag = '0;
    assign phasor3.valid = 1'b0;
    assign phasor3.phasor = '0;
    assign phasor3.win_idx = '0;
    assign phasor3.last = 1'b0;
    assign phasor3.tag = '0;

  end else begin : g_cs

    lip_phgen_cs u_cs (
        .clk    (clk),
        .rst_n  (rst_n),
        .pass   (pass),
        .busy   (cs_busy),
        .phasor1(phasor1),
        .phasor2(phasor2),
        .phasor3(phasor3)
    );

    assign rd_busy = 1'b0;
    assign unit_rst_n = rst_n;
    assign occupancy = '0;
    assign bank_full = '0;
    assign geo_start = 1'b0;
    assign geo_done = 1'b0;
    assign geo_running = 1'b0;
    assign geo_bin_number = '0;
    assign geo_bank = 1'b0;
    assign valid_pipe = '0;
    assign fifo_in_ready = 1'b1;
    assign fifo_count = '0;

    assign table_in.ready = 1'b0;
    assign chirp.valid = 1'b0;
    assign chirp.data = '0;
    assign chirp.last = 1'b0;
    assign chirp.eop = 1'b0;
    assign chirp.tag = '0;
    assign phasor.valid = 1'b0;
    assign phasor.phasor = '0;
    assign phasor.win_idx = '0;
    assign phasor.last = 1'b0;
    assign phasor.tag = '0;
    assign shift.valid = 1'b0;
    assign shift.start = '0;
    assign shift.slope = '0;
    assign shift.tag = '0;

  end

  assign busy = rd_busy || cs_busy;

endmodule
