// Doppler centroid estimator. In pass A every raw sample is multiplied by the
// conjugate of the same range cell one pulse earlier, which a line RAM holds,
// and the products of each 64-cell block are summed in a short pipelined
// accumulator. Once per block and pulse that sum is added into a 64-bit pair
// per block. The CS build sees pass S1 in azimuth order instead and keeps one
// running pair. After the last sample we write the pairs to DCE_BASE and stay
// busy until every burst has its B response.
module lip_dce
  import lip_pkg::*;
#(
    parameter int BUILD  = BUILD_RD,
    parameter int LOG2_N = LOG2_N_MAX
) (
    input logic clk,
    input logic rst_n,

    lip_pass_if.unit pass,
    output logic busy,

    lip_raw_if.snk raw,
    lip_wr_if.src  wr
);

  localparam pass_t RAW_PASS = (BUILD == BUILD_CS) ? PASS_S1 : PASS_A;
  localparam int LOG2_BLOCK = 6;
  localparam int CELL_W = LOG2_N;
  localparam int BLOCK_W = LOG2_N - LOG2_BLOCK;
  localparam int BLOCKS = 1 << BLOCK_W;
  localparam int SAMPLE_W = 16;
  localparam int PROD_W = 2 * SAMPLE_W;
  localparam int CORR_W = PROD_W + 1;
  localparam int BLOCK_SUM_W = CORR_W + LOG2_BLOCK;
  localparam int ACC_W = 64;

  // Two blocks per beat, so at most N/128 beats
  localparam int BEATS_W = BLOCK_W;
  localparam int PAGE_BEATS = PAGE_BYTES / BEAT_BYTES;
  localparam int SLOT_W = $clog2(PAGE_BEATS);
  localparam int RUN_W = AXI_LEN_W + 1;
  localparam int BEAT_FIFO_DEPTH = 2;
  localparam int FIFO_COUNT_W = $clog2(BEAT_FIFO_DEPTH + 1);

  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [BEATS_W-1:0] beats_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [RUN_W-1:0] run_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [CORR_W-1:0] corr_t;
  typedef logic signed [BLOCK_SUM_W-1:0] block_sum_t;
  typedef logic signed [ACC_W-1:0] acc_part_t;

  typedef struct packed {
    acc_part_t im;
    acc_part_t re;
  } acc_t;

  // Position of a sample in the pass
  typedef struct packed {
    logic  first;
    logic  eop;
    cell_t cell_index;
  } pos_t;

  typedef struct packed {
    pos_t pos;
    logic [31:0] data;
  } tap_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_ACC,
    ST_WRITE
  } state_t;

  state_t state;
  logic start;
  logic stop;
  logic launch;
  logic taking;

  // Line position and line RAM ports, seen only by the checker
  // verilator lint_off UNUSEDSIGNAL
  cell_t line_pos;
  logic line_re;
  cell_t line_raddr;
  logic line_wr;
  cell_t line_wr_addr;
  // verilator lint_on UNUSEDSIGNAL

  // Block accumulators
  logic acc_we;
  logic acc_final;
  block_t acc_waddr;
  acc_t acc_wdata;
  logic acc_re;
  block_t acc_raddr;
  acc_t acc_rdata;

  // Result writes
  beats_t beats_start;
  beats_t beats_total;
  beats_t beats_last;
  logic stopping;
  logic aw_want;
  logic aw_fire;
  beats_t aw_beat;
  slot_t aw_slot;
  addr_t aw_next;
  run_t page_left;
  run_t beats_left;
  run_t burst_beats;
  beats_t covered;
  beats_t outstanding;
  beats_t read_beat;
  logic read_half;
  logic read_start;
  logic read_fire;
  logic [FIFO_COUNT_W-1:0] reserved;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic [RAM_RD_LAT-1:0] land_valid;
  logic [RAM_RD_LAT-1:0] land_half;
  logic push;
  // The credit count keeps room for every read, so only the checker needs this
  // verilator lint_off UNUSEDSIGNAL
  logic fifo_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  acc_t beat_low;
  logic w_fire;
  beats_t w_beat;
  slot_t w_slot;
  logic write_done;

  assign start  = pass.ctl.start && pass.ctl.pass == RAW_PASS;
  assign stop   = pass.ctl.stop;
  assign launch = start && !stop && state == ST_IDLE;
  assign taking = raw.valid && state == ST_ACC && !stop;

  // Pass state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      stopping <= 1'b0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (launch) state <= ST_ACC;
        end
        ST_ACC: begin
          if (stop) state <= ST_IDLE;
          else if (acc_we && acc_final) state <= ST_WRITE;
        end
        ST_WRITE: begin
          if (write_done) begin
            state <= ST_IDLE;
            stopping <= 1'b0;
          end else if (stop) begin
            stopping <= 1'b1;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  assign busy = state != ST_IDLE;

  assign beats_start = beats_t'(1) << (pass.ctl.prm.log2_nr - log2n_t'(LOG2_BLOCK + 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_total <= '0;
      beats_last  <= '0;
    end else if (launch) begin
      beats_total <= beats_start;
      beats_last  <= beats_start - beats_t'(1);
    end
  end


  if (BUILD == BUILD_CS) begin : g_pair

    // Pass S1 taps two azimuth lines at once, cells 2cp and 2cp + 1, pulses
    // in order, so the previous pulse of each lane is the beat before and the
    // cell pairs of a 64-cell block arrive together. One running pair per
    // block replaces the line RAM and the read-modify-write.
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
          pulse_count <= raw.last ? '0 : pulse_count + cell_t'(1);
          if (raw.last) pair_count <= pair_count + pair_index_t'(1);
        end
      end
    end

    assign first_pulse = pulse_count == '0;
    assign line_pos = pulse_count;
    assign line_re = 1'b0;
    assign line_raddr = '0;
    assign line_wr = 1'b0;
    assign line_wr_addr = '0;

    always_ff @(posedge clk) begin
      if (taking) begin
        in_pos.first <= first_pulse;
        in_pos.block_start <= first_pulse && pair_count[LOG2_BLOCK_PAIRS-1:0] == '0;
        in_pos.block_end <= raw.last && (&pair_count[LOG2_BLOCK_PAIRS-1:0]);
        in_pos.eop <= raw.eop;
        in_pos.block <= block_t'(pair_count >> LOG2_BLOCK_PAIRS);
        in_data <= {raw.data_odd, raw.data};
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

    assign acc_re = (state == ST_WRITE) && read_fire;
    assign acc_raddr = block_t'({read_beat, read_half});

  end else begin : g_line

    // Input and line RAM
    cell_t cell_count;
    logic first_pulse;
    logic in_valid;
    tap_t in_tap;
    logic [RAM_RD_LAT-1:0] delay_valid;
    tap_t [RAM_RD_LAT-1:0] delay_tap;
    logic line_valid;
    tap_t line_tap;
    logic line_we;
    cell_t line_waddr;
    logic [31:0] line_wdata;
    logic [31:0] line_rdata;

    // Products and block sums
    sample_t cur_i;
    sample_t cur_q;
    sample_t prev_i;
    sample_t prev_q;
    logic prod_valid;
    pos_t prod_pos;
    prod_t prod_ii;
    prod_t prod_qq;
    prod_t prod_qi;
    prod_t prod_iq;
    logic corr_valid;
    pos_t corr_pos;
    corr_t corr_re;
    corr_t corr_im;
    logic block_done;
    pos_t block_pos;
    block_sum_t block_re;
    block_sum_t block_im;

    logic [RAM_RD_LAT-1:0] rmw_valid;
    pos_t rmw_pos;
    block_sum_t hold_re;
    block_sum_t hold_im;
    acc_t acc_old;

    // The odd lane of the tap is used in pass S1 only
    // verilator lint_off UNUSEDSIGNAL
    logic [31:0] odd_unused;
    // verilator lint_on UNUSEDSIGNAL

    assign odd_unused = raw.data_odd;
    assign line_pos = cell_count;
    assign line_re = in_valid;
    assign line_raddr = in_tap.pos.cell_index;
    assign line_wr = line_we;
    assign line_wr_addr = line_waddr;

    // Raw tap
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_valid <= 1'b0;
        cell_count <= '0;
        first_pulse <= 1'b0;
      end else begin
        in_valid <= taking;
        if (launch) begin
          cell_count  <= '0;
          first_pulse <= 1'b1;
        end else if (taking) begin
          cell_count <= raw.last ? '0 : cell_count + cell_t'(1);
          if (raw.last) first_pulse <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      in_tap.pos.first <= first_pulse;
      in_tap.pos.eop <= raw.eop;
      in_tap.pos.cell_index <= cell_count;
      in_tap.data <= raw.data;
    end

    // Line RAM. Cell r is read as its sample enters and rewritten
    // RAM_RD_LAT + 1 cycles later, when the old value has left the RAM, because
    // a read and a write of one address in the same cycle return an undefined
    // word. The write port takes its own register stage, because at 16,384 cells
    // the RAM tiles load a shared write-data net enough to make the products
    // miss the clock.
    always_ff @(posedge clk) begin
      if (!rst_n || stop) begin
        delay_valid <= '0;
      end else begin
        delay_valid <= {delay_valid[RAM_RD_LAT-2:0], in_valid};
      end
    end

    always_ff @(posedge clk) begin
      delay_tap <= {delay_tap[RAM_RD_LAT-2:0], in_tap};
    end

    assign line_valid = delay_valid[RAM_RD_LAT-1];
    assign line_tap   = delay_tap[RAM_RD_LAT-1];

    always_ff @(posedge clk) begin
      if (!rst_n || stop) begin
        line_we <= 1'b0;
      end else begin
        line_we <= line_valid;
      end
    end

    always_ff @(posedge clk) begin
      line_waddr <= line_tap.pos.cell_index;
      line_wdata <= line_tap.data;
    end

    lip_ram_1r1w #(
        .WIDTH(32),
        .DEPTH(1 << LOG2_N)
    ) u_line (
        .clk  (clk),
        .we   (line_we),
        .waddr(line_waddr),
        .wdata(line_wdata),
        .re   (in_valid),
        .raddr(in_tap.pos.cell_index),
        .rdata(line_rdata)
    );

    // Products
    assign cur_i  = line_tap.data[15:0];
    assign cur_q  = line_tap.data[31:16];
    assign prev_i = line_rdata[15:0];
    assign prev_q = line_rdata[31:16];

    always_ff @(posedge clk) begin
      if (!rst_n || stop) begin
        prod_valid <= 1'b0;
      end else begin
        prod_valid <= line_valid;
      end
    end

    always_ff @(posedge clk) begin
      prod_pos <= line_tap.pos;
      prod_ii  <= prod_t'(cur_i) * prod_t'(prev_i);
      prod_qq  <= prod_t'(cur_q) * prod_t'(prev_q);
      prod_qi  <= prod_t'(cur_q) * prod_t'(prev_i);
      prod_iq  <= prod_t'(cur_i) * prod_t'(prev_q);
    end

    // Lag-one product, zero on the first pulse whose line RAM holds nothing yet
    always_ff @(posedge clk) begin
      if (!rst_n || stop) begin
        corr_valid <= 1'b0;
      end else begin
        corr_valid <= prod_valid;
      end
    end

    always_ff @(posedge clk) begin
      corr_pos <= prod_pos;
      if (prod_pos.first) begin
        corr_re <= '0;
        corr_im <= '0;
      end else begin
        corr_re <= corr_t'(prod_ii) + corr_t'(prod_qq);
        corr_im <= corr_t'(prod_qi) - corr_t'(prod_iq);
      end
    end

    // Block sums over 64 cells
    always_ff @(posedge clk) begin
      if (!rst_n || stop) begin
        block_done <= 1'b0;
      end else begin
        block_done <= corr_valid && (&corr_pos.cell_index[LOG2_BLOCK-1:0]);
      end
    end

    always_ff @(posedge clk) begin
      if (corr_valid) begin
        block_pos <= corr_pos;
        if (corr_pos.cell_index[LOG2_BLOCK-1:0] == '0) begin
          block_re <= block_sum_t'(corr_re);
          block_im <= block_sum_t'(corr_im);
        end else begin
          block_re <= block_re + block_sum_t'(corr_re);
          block_im <= block_im + block_sum_t'(corr_im);
        end
      end
    end

    // Block accumulators. A block comes back at most once every 64 cycles, so
    // the read, add and write of one block never overlap those of the next.
    always_ff @(posedge clk) begin
      if (!rst_n || stop) begin
        rmw_valid <= '0;
        acc_we <= 1'b0;
      end else begin
        rmw_valid <= {rmw_valid[RAM_RD_LAT-2:0], block_done};
        acc_we <= rmw_valid[RAM_RD_LAT-1];
      end
    end

    always_ff @(posedge clk) begin
      if (block_done) begin
        rmw_pos <= block_pos;
        hold_re <= block_re;
        hold_im <= block_im;
      end
    end

    // The first pulse starts the pair from zero instead of the stale RAM word
    assign acc_old = rmw_pos.first ? '0 : acc_rdata;

    always_ff @(posedge clk) begin
      acc_final <= rmw_pos.eop;
      acc_waddr <= rmw_pos.cell_index[CELL_W-1:LOG2_BLOCK];
      acc_wdata.re <= acc_old.re + acc_part_t'(hold_re);
      acc_wdata.im <= acc_old.im + acc_part_t'(hold_im);
    end

    assign acc_re = (state == ST_WRITE) ? read_fire : block_done;
    assign acc_raddr = (state == ST_WRITE) ? block_t'({read_beat, read_half}) :
        block_pos.cell_index[CELL_W-1:LOG2_BLOCK];

  end

  lip_ram_1r1w #(
      .WIDTH($bits(acc_t)),
      .DEPTH(BLOCKS)
  ) u_acc (
      .clk  (clk),
      .we   (acc_we),
      .waddr(acc_waddr),
      .wdata(acc_wdata),
      .re   (acc_re),
      .raddr(acc_raddr),
      .rdata(acc_rdata)
  );

  // Bursts run to the end of the results or of the 4 KB page. The length is
  // registered ahead of the address add, which is safe because a new AW is
  // raised at the earliest two cycles after the previous one.
  assign page_left  = run_t'(PAGE_BEATS) - run_t'(aw_slot);
  assign beats_left = run_t'(beats_total) - run_t'(aw_beat);

  always_ff @(posedge clk) begin
    burst_beats <= (beats_left < page_left) ? beats_left : page_left;
  end

  assign aw_want = state == ST_WRITE && !stopping && !stop && !wr.aw_valid &&
      aw_beat != beats_total;
  assign aw_fire = wr.aw_valid && wr.aw_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr.aw_valid <= 1'b0;
      aw_beat <= '0;
      aw_slot <= '0;
      aw_next <= '0;
      covered <= '0;
      outstanding <= '0;
    end else begin
      if (launch) begin
        aw_beat <= '0;
        aw_slot <= pass.ctl.prm.dce_base[$clog2(BEAT_BYTES)+:SLOT_W];
        aw_next <= pass.ctl.prm.dce_base;
        covered <= '0;
      end else if (aw_want) begin
        wr.aw_valid <= 1'b1;
        aw_beat <= aw_beat + beats_t'(burst_beats);
        aw_slot <= aw_slot + slot_t'(burst_beats);
        aw_next <= aw_next + (addr_t'(burst_beats) << $clog2(BEAT_BYTES));
      end else if (aw_fire) begin
        wr.aw_valid <= 1'b0;
        covered <= aw_beat;
      end
      if (aw_fire != wr.b_valid) begin
        outstanding <= aw_fire ? outstanding + beats_t'(1) : outstanding - beats_t'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_want) begin
      wr.aw_addr <= aw_next;
      wr.aw_len  <= axi_len_t'(burst_beats - run_t'(1));
    end
  end

  // Readout, two pairs per beat, only for beats whose burst is issued
  assign read_start = state == ST_WRITE && !read_half && read_beat != covered &&
      (32'(fifo_count) + 32'(reserved) < BEAT_FIFO_DEPTH);
  assign read_fire = read_start || read_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_beat  <= '0;
      read_half  <= 1'b0;
      reserved   <= '0;
      land_valid <= '0;
    end else begin
      if (launch) begin
        read_beat <= '0;
        read_half <= 1'b0;
      end else if (read_fire) begin
        read_half <= !read_half;
        if (read_half) read_beat <= read_beat + beats_t'(1);
      end
      if (read_start != push) begin
        reserved <= read_start ? reserved + FIFO_COUNT_W'(1) : reserved - FIFO_COUNT_W'(1);
      end
      land_valid <= {land_valid[RAM_RD_LAT-2:0], read_fire};
    end
  end

  always_ff @(posedge clk) begin
    land_half <= {land_half[RAM_RD_LAT-2:0], read_half};
    if (land_valid[RAM_RD_LAT-1] && !land_half[RAM_RD_LAT-1]) beat_low <= acc_rdata;
  end

  assign push = land_valid[RAM_RD_LAT-1] && land_half[RAM_RD_LAT-1];

  lip_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  ({acc_rdata, beat_low}),
      .out_valid(wr.w_valid),
      .out_ready(wr.w_ready),
      .out_data (wr.w_data),
      .count    (fifo_count)
  );

  // Write data
  assign wr.w_strb = '1;
  assign wr.w_last = (&w_slot) || w_beat == beats_last;
  assign w_fire = wr.w_valid && wr.w_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat <= '0;
      w_slot <= '0;
    end else if (launch) begin
      w_beat <= '0;
      w_slot <= pass.ctl.prm.dce_base[$clog2(BEAT_BYTES)+:SLOT_W];
    end else if (w_fire) begin
      w_beat <= w_beat + beats_t'(1);
      w_slot <= w_slot + slot_t'(1);
    end
  end

  // Done once every issued burst is sent and answered
  assign write_done = state == ST_WRITE && !wr.aw_valid &&
      (stopping || aw_beat == beats_total) && w_beat == covered && outstanding == '0;

endmodule
