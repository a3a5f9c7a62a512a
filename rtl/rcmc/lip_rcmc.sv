// Range cell migration correction of pass C. Input beats go into a window
// buffer that keeps the newest 128 cells of each of the group's four lines,
// banked by cell so that one read gives the ten cells under both lanes' taps.
// An output beat is issued once the input is 35 cell pairs ahead of it or its
// line is complete, and it then runs through the shift, the buffer read, the
// eight products and the adder tree in a pipeline that advances on one
// registered enable, into a four-entry output FIFO.
module lip_rcmc
  import lip_pkg::*;
  import lip_interp_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX
) (
    input  logic             clk,
    input  logic             rst_n,
           lip_pass_if.unit  pass,
    output logic             busy,
           lip_stream_if.snk in,
           lip_stream_if.src out,
           lip_shift_if.snk  shift,
           lip_evt_if.rcmc   evt
);

  localparam int LANES = 2;
  localparam int BANKS = 16;
  localparam int RING_W = 7;
  localparam int RING_PAIR_W = RING_W - 1;
  localparam int PHASE_W = $clog2(INTERP_PHASES);
  localparam int OFFSET_W = 7;
  localparam int BANK_DEPTH = 4 * (1 << RING_W) / BANKS;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int SPAN = INTERP_TAPS + 2;
  localparam int FILL_W = 7;
  localparam int PAIR_W = LOG2_N;
  localparam int CELL_W = LOG2_N + 2;
  localparam int GROUP_W = LOG2_N_MAX - 1;
  localparam int FIR_LAT = FP_MUL_LAT + 3 * FP_ADD_LAT;
  localparam int FIFO_DEPTH = 4;
  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);

  // Input pairs needed ahead of an output pair: 64 cells of shift, four taps
  // past the shifted position and the second lane. The input may run up to
  // LIMIT pairs ahead, which keeps its writes clear of every cell that an
  // issued beat can still read from the 64-pair ring.
  localparam int LEAD = 35;
  localparam int LIMIT = 48;

  typedef struct packed {
    logic last;
    logic eop;
    tag_t tag;
  } ctl_t;

  typedef struct packed {
    logic last;
    logic eop;
    logic first;
    logic [1:0] bin;
    logic [RING_PAIR_W-1:0] ring_pair;
    logic [PAIR_W-1:0] pair;
  } issue_t;

  typedef struct packed {
    ctl_t ctl;
    cplx_t [LANES-1:0] data;
  } beat_t;

  // Pass state
  logic active;
  logic start_q;
  logic flush;
  logic finished;
  logic clear;
  logic [PAIR_W-1:0] line_pairs;
  logic [CELL_W-1:0] line_cells;
  logic [GROUP_W-1:0] group_count;
  logic [PAIR_W-1:0] start_pairs;

  // Input side
  logic in_fire;
  logic [1:0] in_bin;
  logic [RING_PAIR_W-1:0] write_pair;
  logic [FILL_W-1:0] fill;

  // Issue
  logic advance;
  logic advance_late;
  logic can_issue;
  logic issue;
  logic issue_done;
  logic [1:0] out_bin;
  logic [PAIR_W-1:0] out_pair;
  logic [PAIR_W-1:0] pairs_left;
  logic [GROUP_W-1:0] out_group;
  logic [RING_PAIR_W-1:0] read_pair;
  logic [3:0] line_loaded;
  issue_t issue_beat;

  // Shift stage output
  logic shifted_valid;
  issue_t shifted;
  tag_t shifted_tag;
  logic [OFFSET_W-1:0] offset[LANES];
  logic [PHASE_W-1:0] phase[LANES];
  logic [LANES-1:0] over;
  logic [3:0] reported;
  logic signed [CELL_W-1:0] tap_start;

  // Address stage
  logic address_valid;
  ctl_t address_ctl;
  logic [1:0] address_bin;
  logic signed [CELL_W-1:0] address_cell;
  logic [RING_W-1:0] address_ring;
  logic address_step;
  logic [PHASE_W-1:0] address_phase[LANES];
  logic read;
  logic [BANK_ADDR_W-1:0] read_addr[BANKS];
  logic [SPAN-1:0] span_mask;
  cplx_t bank_data[BANKS];

  // Read stage, alongside the RAM array and its output register
  logic read_valid;
  ctl_t read_ctl;
  logic [SPAN-1:0] read_mask;
  logic [3:0] read_rotate;
  logic read_step;
  logic [PHASE_W-1:0] read_phase[LANES];
  logic data_valid;
  ctl_t data_ctl;
  logic [SPAN-1:0] data_mask;
  logic [3:0] data_rotate;
  logic data_step;
  logic [PHASE_W-1:0] data_phase[LANES];

  // Taps and filter
  cplx_t window[SPAN];
  logic tap_valid;
  ctl_t tap_ctl;
  cplx_t tap_data[LANES][INTERP_TAPS];
  fp32_t tap_coef[LANES][INTERP_TAPS];
  logic [FIR_LAT-1:0] fir_valid;
  ctl_t fir_ctl[FIR_LAT];
  cplx_t [LANES-1:0] fir_out;

  // Output FIFO
  logic fifo_rst_n;
  logic fifo_push;
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic pop;
  logic [COUNT_W-1:0] fifo_count;
  logic [COUNT_W+1:0] fifo_level;
  beat_t fifo_in;
  beat_t fifo_out;

  // Pass control. Busy and active answer start and stop at once. The
  // pipeline clears from registered copies of stop and of the pass end, so
  // it is already clear when the next pass starts, and the pass length
  // loads from the registered start before the first beat can issue.
  assign start_pairs = PAIR_W'((((LOG2_N_MAX + 1)'(1) << pass.ctl.prm.log2_nr)
      - pass.ctl.prm.chirp_len) >> 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy   <= 1'b0;
      active <= 1'b0;
    end else if (pass.ctl.stop) begin
      busy   <= 1'b0;
      active <= 1'b0;
    end else if (pass.ctl.start) begin
      busy   <= pass.ctl.pass == PASS_C;
      active <= pass.ctl.pass == PASS_C;
    end else if (pop && out.eop) begin
      busy   <= 1'b0;
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q  <= 1'b0;
      flush    <= 1'b0;
      finished <= 1'b0;
    end else begin
      start_q  <= pass.ctl.start;
      flush    <= pass.ctl.stop;
      finished <= pop && out.eop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_pairs  <= '0;
      line_cells  <= '0;
      group_count <= '0;
    end else if (start_q) begin
      line_pairs  <= start_pairs;
      line_cells  <= CELL_W'({start_pairs, 1'b0});
      group_count <= GROUP_W'(1) << (pass.ctl.prm.log2_np - 4'd2);
    end
  end

  assign clear = !rst_n || flush || finished;

  // Input writes
  assign in.ready = active && (fill < FILL_W'(LIMIT));
  assign in_fire = in.valid && in.ready;

  always_ff @(posedge clk) begin
    if (clear) begin
      in_bin <= '0;
      write_pair <= '0;
    end else if (in_fire) begin
      in_bin <= in_bin + 2'd1;
      if (in_bin == 2'd3) write_pair <= write_pair + RING_PAIR_W'(1);
    end
  end

  // Complete input pairs ahead of the next output pair
  always_ff @(posedge clk) begin
    if (clear) begin
      fill <= '0;
    end else if ((in_fire && in_bin == 2'd3) != (issue && out_bin == 2'd3)) begin
      fill <= (in_fire && in_bin == 2'd3) ? fill + FILL_W'(1) : fill - FILL_W'(1);
    end
  end

  // Output beats in input order, bins 0 to 3 for each pair
  assign can_issue = active && !issue_done &&
      (out_pair != '0 || line_loaded[out_bin]) &&
      (fill >= FILL_W'(LEAD) || PAIR_W'(fill) >= pairs_left);
  assign issue = advance && can_issue;

  always_ff @(posedge clk) begin
    if (clear) begin
      out_bin <= '0;
      out_pair <= '0;
      pairs_left <= '0;
      out_group <= '0;
      read_pair <= '0;
      issue_done <= 1'b0;
    end else if (start_q) begin
      pairs_left <= start_pairs;
    end else if (issue) begin
      out_bin <= out_bin + 2'd1;
      if (out_bin == 2'd3) begin
        read_pair <= read_pair + RING_PAIR_W'(1);
        if (pairs_left == PAIR_W'(1)) begin
          out_pair   <= '0;
          pairs_left <= line_pairs;
          out_group  <= out_group + GROUP_W'(1);
          issue_done <= out_group == group_count - GROUP_W'(1);
        end else begin
          out_pair   <= out_pair + PAIR_W'(1);
          pairs_left <= pairs_left - PAIR_W'(1);
        end
      end
    end
  end

  always_comb begin
    issue_beat.last = pairs_left == PAIR_W'(1) && out_bin == 2'd3;
    issue_beat.eop = issue_beat.last && out_group == group_count - GROUP_W'(1);
    issue_beat.first = out_pair == '0;
    issue_beat.bin = out_bin;
    issue_beat.ring_pair = read_pair;
    issue_beat.pair = out_pair;
  end

  // Shift along the line
  lip_rcmc_shift #(
      .PAYLOAD_W($bits(issue_t)),
      .PHASE_W  (PHASE_W),
      .OFFSET_W (OFFSET_W)
  ) u_shift (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .active       (active),
      .en           (advance),
      .shift        (shift),
      .line_loaded  (line_loaded),
      .issue        (issue),
      .issue_bin    (out_bin),
      .issue_first  (issue_beat.first),
      .issue_payload(issue_beat),
      .out_valid    (shifted_valid),
      .out_payload  (shifted),
      .out_tag      (shifted_tag),
      .out_offset   (offset),
      .out_phase    (phase),
      .out_over     (over)
  );

  // Saturation, reported once per line
  always_ff @(posedge clk) begin
    if (clear) begin
      reported <= '0;
    end else if (advance && shifted_valid) begin
      reported[shifted.bin] <= (over != '0) || (!shifted.first && reported[shifted.bin]);
    end
  end

  // The event drops at once on a stop, a cycle before the pipeline clears
  always_ff @(posedge clk) begin
    if (clear || pass.ctl.stop) begin
      evt.shift_sat <= 1'b0;
    end else begin
      evt.shift_sat <= advance && shifted_valid && (over != '0) &&
          (shifted.first || !reported[shifted.bin]);
    end
  end

  // Tap start in the line and in the ring. The offset steps by at most one
  // cell per cell, so lane 1 starts one or two cells after lane 0.
  assign tap_start = CELL_W'({shifted.pair, 1'b0}) + CELL_W'(offset[0]) - CELL_W'(3);

  always_ff @(posedge clk) begin
    if (clear) begin
      address_valid <= 1'b0;
    end else if (advance) begin
      address_valid <= shifted_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && shifted_valid) begin
      address_ctl   <= '{last: shifted.last, eop: shifted.eop, tag: shifted_tag};
      address_bin   <= shifted.bin;
      address_cell  <= tap_start;
      address_ring  <= {shifted.ring_pair, 1'b0} + offset[0] - RING_W'(3);
      address_step  <= offset[1] != offset[0];
      address_phase <= phase;
    end
  end

  // Buffer read of the sixteen cells from the tap start, and the mask of the
  // cells that lie inside the line
  assign read = advance && address_valid;

  // A bank below the start bank holds the cell of the next row
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_read_addr
    logic wrap;

    if (bank == BANKS - 1) begin : g_last
      assign wrap = 1'b0;
    end else begin : g_other
      assign wrap = 4'(bank) < address_ring[3:0];
    end

    assign read_addr[bank] = {address_bin, address_ring[RING_W-1:4] + 3'(wrap)};
  end

  always_comb begin
    for (int i = 0; i < SPAN; i++) begin
      logic signed [CELL_W-1:0] position;
      position = address_cell + CELL_W'(i);
      span_mask[i] = position >= 0 && position < $signed(line_cells);
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    lip_ram_1r1w #(
        .WIDTH(CPLX_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk  (clk),
        .we   (in_fire && write_pair[2:0] == 3'(bank / 2)),
        .waddr({in_bin, write_pair[RING_PAIR_W-1:3]}),
        .wdata(in.data[bank%2]),
        .re   (read),
        .raddr(read_addr[bank]),
        .rdata(bank_data[bank])
    );
  end

  // The RAM output register loads every cycle, so the beat in it cannot
  // wait. Its side registers do the same, and every stage after them runs
  // on the enable delayed by one cycle, which keeps the late half of the
  // pipeline an exact one-cycle copy of an ideal stalled pipeline.
  always_ff @(posedge clk) begin
    if (clear) begin
      read_valid <= 1'b0;
      data_valid <= 1'b0;
    end else begin
      if (advance) read_valid <= address_valid;
      data_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && address_valid) begin
      read_ctl <= address_ctl;
      read_mask <= span_mask;
      read_rotate <= address_ring[3:0];
      read_step <= address_step;
      read_phase <= address_phase;
    end
    data_ctl <= read_ctl;
    data_mask <= read_mask;
    data_rotate <= read_rotate;
    data_step <= read_step;
    data_phase <= read_phase;
  end

  // Rotate to the tap start and zero the cells outside the line
  always_comb begin
    for (int i = 0; i < SPAN; i++) begin
      window[i] = data_mask[i] ? bank_data[4'(data_rotate+4'(i))] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      tap_valid <= 1'b0;
    end else if (advance_late) begin
      tap_valid <= data_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance_late && data_valid) begin
      tap_ctl <= data_ctl;
      for (int tap = 0; tap < INTERP_TAPS; tap++) begin
        tap_data[0][tap] <= window[tap];
        tap_data[1][tap] <= data_step ? window[tap+2] : window[tap+1];
        for (int lane = 0; lane < LANES; lane++) begin
          tap_coef[lane][tap] <= INTERP_COEF[{data_phase[lane], 3'(tap)}];
        end
      end
    end
  end

  // Products and sums
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    lip_rcmc_fir u_fir (
        .clk (clk),
        .en  (advance_late),
        .x   (tap_data[lane]),
        .coef(tap_coef[lane]),
        .y   (fir_out[lane])
    );
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      fir_valid <= '0;
    end else if (advance_late) begin
      fir_valid <= {fir_valid[FIR_LAT-2:0], tap_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance_late) begin
      fir_ctl[0] <= tap_ctl;
      for (int stage = 1; stage < FIR_LAT; stage++) fir_ctl[stage] <= fir_ctl[stage-1];
    end
  end

  // Output FIFO and the enable. The late half can still push in the cycle
  // after the enable drops, so the enable asks for room for two more beats.
  assign fifo_push = advance_late && fir_valid[FIR_LAT-1];
  assign fifo_in = '{ctl: fir_ctl[FIR_LAT-1], data: fir_out};
  assign fifo_rst_n = !clear;
  assign pop = out.valid && out.ready;
  assign fifo_level = (COUNT_W + 2)'(fifo_count) + (COUNT_W + 2)'(fifo_push) -
      (COUNT_W + 2)'(pop) + (COUNT_W + 2)'(advance);

  always_ff @(posedge clk) begin
    if (clear) begin
      advance <= 1'b0;
      advance_late <= 1'b0;
    end else begin
      advance <= fifo_level < (COUNT_W + 2)'(FIFO_DEPTH);
      advance_late <= advance;
    end
  end

  lip_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (fifo_rst_n),
      .in_valid (fifo_push),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_out_valid),
      .out_ready(out.ready && !flush),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  // The FIFO still holds beats in the cycle after a stop
  assign out.valid = fifo_out_valid && !flush;
  assign out.data  = fifo_out.data;
  assign out.last  = fifo_out.ctl.last;
  assign out.eop   = fifo_out.ctl.eop;
  assign out.tag   = fifo_out.ctl.tag;

endmodule
