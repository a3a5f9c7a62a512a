// Formal harness for the CS build of lip_ct: S1 and S2 write-once and ordering
module ct_cs_formal
  import lip_pkg::*;
#(
    parameter int LOG2_NR = 3,
    parameter int LOG2_NP = 2,
    parameter int CHIRP = 4,
    // One pass type, or PASS_NONE for any of S1 to S3
    parameter int PASS = PASS_NONE,
    // The idle rule is left out of the unbounded runs, where PDR does not
    // converge on it
    parameter bit IDLE_CHECK = 1'b1
) (
    input logic clk,

    // Free choices of the environment, new every cycle
    input logic any_start,
    input logic [1:0] any_pass,
    input logic any_stop,
    input logic any_ar_ready,
    input logic any_r_valid,
    input logic any_aw_ready,
    input logic any_w_ready,
    input logic any_b_valid,
    input logic any_out_ready,
    input logic any_in_valid,
    input logic [31:0] any_p0_in,
    input logic [4:0] any_watched
);

  localparam int LOG2_N = 3;
  localparam int RBUF_LOG2 = 3;
  localparam int WORK_BLOCKS = ((1 << LOG2_NR) - CHIRP) / 2 * (1 << LOG2_NP) / 4;
  localparam int AUX_BEATS = (1 << LOG2_NR) * (1 << LOG2_NP) / 4;
  localparam addr_t WORK_BASE = 40'h00_0000_1000;
  localparam addr_t AUX_BASE = 40'h00_0000_2000;

  // Reset in the first cycle only
  logic [1:0] age = '0;
  logic rst_n;

  always_ff @(posedge clk) begin
    if (age != 2'd3) age <= age + 2'd1;
  end

  assign rst_n = age != 2'd0;

  lip_pass_if pass ();
  lip_rd_if rd ();
  lip_wr_if wr ();
  lip_stream_if #(.LANES(2)) rd_out ();
  lip_stream_if #(.LANES(2)) wr_in ();
  lip_raw_if raw ();
  lip_evt_if evt ();
  logic busy;

  lip_ct #(
      .BUILD(BUILD_CS),
      .LOG2_N(LOG2_N),
      .RBUF_LOG2(RBUF_LOG2)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .pass  (pass),
      .busy  (busy),
      .rd    (rd),
      .wr    (wr),
      .rd_out(rd_out),
      .wr_in (wr_in),
      .raw   (raw),
      .evt   (evt)
  );

  // Blocks are counted in 32-byte units, the size of an S1 write. Aux beats
  // are 0 to 15 and the two halves of work block b are 16 + 2b and 17 + 2b.
  function automatic logic [4:0] unit_of(addr_t addr);
    if (addr >= AUX_BASE && addr < AUX_BASE + 40'(AUX_BEATS * 32)) return 5'((addr - AUX_BASE) >> 5);
    if (addr >= WORK_BASE && addr < WORK_BASE + 40'(WORK_BLOCKS * 64)) begin
      return 5'(AUX_BEATS) + 5'((addr - WORK_BASE) >> 5);
    end
    return 5'd31;
  endfunction

  // Constants chosen by the solver. They are taken from free inputs in the
  // reset cycle, because zinit would otherwise tie a self-holding register
  // to zero.
  logic [31:0] any_p0;
  logic [ 4:0] watched;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_p0  <= any_p0_in;
      watched <= any_watched;
    end
  end

  logic watched_aux;
  logic watched_work;

  assign watched_aux  = watched < 5'(AUX_BEATS);
  assign watched_work = watched >= 5'(AUX_BEATS) && watched < 5'(AUX_BEATS + 2 * WORK_BLOCKS);

  // Pass control, a new pass only once the unit is idle
  logic  started;
  pass_t pass_choice;

  always_comb begin
    unique case (any_pass)
      2'd0: pass_choice = PASS_S1;
      2'd1: pass_choice = PASS_S2;
      default: pass_choice = PASS_S3;
    endcase
    if (PASS != PASS_NONE) pass_choice = pass_t'(PASS);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass.ctl <= '0;
      started  <= 1'b0;
    end else begin
      pass.ctl.start <= 1'b0;
      pass.ctl.stop <= 1'b0;
      started <= pass.ctl.start;
      if (any_start && !busy && !pass.ctl.start && !started) begin
        pass.ctl.start <= 1'b1;
        pass.ctl.pass <= pass_choice;
        pass.ctl.prm.log2_nr <= log2n_t'(LOG2_NR);
        pass.ctl.prm.log2_np <= log2n_t'(LOG2_NP);
        pass.ctl.prm.chirp_len <= 15'(CHIRP);
        pass.ctl.prm.p0 <= any_p0;
        pass.ctl.prm.work_base <= WORK_BASE;
        pass.ctl.prm.aux_base <= AUX_BASE;
        pass.ctl.ring.log2_nr <= log2n_t'(LOG2_NR);
        pass.ctl.ring.log2_slots <= 5'd4;
        pass.ctl.ring.ring_base <= 40'h00_0010_0000;
        pass.ctl.ring.status_base <= 40'h00_0020_0000;
      end else if (any_stop && busy) begin
        pass.ctl.stop <= 1'b1;
      end
    end
  end

  assign pass.busy = '0;

  // Memory reads: bursts return in order, each beat whenever the solver likes
  logic [7:0] burst_len[8];
  logic [2:0] burst_head;
  logic [2:0] burst_tail;
  logic [3:0] bursts;
  logic [7:0] beat;
  logic ar_fire;
  logic r_end;

  assign ar_fire = rd.ar_valid && rd.ar_ready;
  assign rd.ar_ready = any_ar_ready;
  assign rd.r_valid = any_r_valid && (bursts != '0);
  assign rd.r_last = rd.r_valid && (beat == burst_len[burst_head]);
  assign rd.r_data = '0;
  assign rd.r_resp = RESP_OKAY;
  assign r_end = rd.r_valid && rd.r_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_head <= '0;
      burst_tail <= '0;
      bursts <= '0;
      beat <= '0;
    end else begin
      if (ar_fire) begin
        burst_len[burst_tail] <= rd.ar_len;
        burst_tail <= burst_tail + 3'd1;
      end
      if (rd.r_valid) beat <= rd.r_last ? '0 : beat + 8'd1;
      if (r_end) burst_head <= burst_head + 3'd1;
      bursts <= bursts + 4'(ar_fire) - 4'(r_end);
    end
  end

  // Memory writes: a B response only for a burst whose W beats are all in
  logic [3:0] b_owed;
  logic w_end;
  logic aw_fire;

  assign aw_fire = wr.aw_valid && wr.aw_ready;
  assign wr.aw_ready = any_aw_ready;
  assign wr.w_ready = any_w_ready;
  assign w_end = wr.w_valid && wr.w_ready && wr.w_last;
  assign wr.b_valid = any_b_valid && (b_owed != '0);
  assign wr.b_resp = RESP_OKAY;

  always_ff @(posedge clk) begin
    if (!rst_n) b_owed <= '0;
    else b_owed <= b_owed + 4'(w_end) - 4'(wr.b_valid);
  end

  // Datapath: any data, but never more samples back than were sent out
  logic [7:0] sent;
  logic [7:0] taken;

  assign rd_out.ready = any_out_ready;
  assign wr_in.valid = any_in_valid && (taken < sent);
  assign wr_in.data = '0;
  assign wr_in.last = 1'b0;
  assign wr_in.eop = 1'b0;
  assign wr_in.tag = '0;

  always_ff @(posedge clk) begin
    if (!rst_n || pass.ctl.start) begin
      sent  <= '0;
      taken <= '0;
    end else begin
      if (rd_out.valid && rd_out.ready) sent <= sent + 8'd1;
      if (wr_in.valid && wr_in.ready) taken <= taken + 8'd1;
    end
  end

  // Bursts that cover the watched unit
  logic [4:0] ar_unit;
  logic [4:0] aw_unit;
  logic ar_watched;
  logic aw_watched;

  assign ar_unit = unit_of(rd.ar_addr);
  assign aw_unit = unit_of(wr.aw_addr);
  assign ar_watched = ar_unit != 5'd31 && watched >= ar_unit && 6'(watched) <= 6'(ar_unit) + 6'(rd.ar_len);
  assign aw_watched = aw_unit != 5'd31 && watched >= aw_unit && 6'(watched) <= 6'(aw_unit) + 6'(wr.aw_len);

  // Writes of the watched unit, and those still waiting for B
  pass_t pass_q;
  logic stopped;
  logic busy_q;
  logic [1:0] writes;
  logic [3:0] open_watched;
  logic watched_queue[16];
  logic [3:0] write_head;
  logic [3:0] write_tail;
  logic own_buffer;

  // Open writes are counted across passes, so an S2 read of the aux buffer
  // is also checked against the S1 writes before it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_q <= PASS_NONE;
      stopped <= 1'b0;
      busy_q <= 1'b0;
      writes <= '0;
      write_head <= '0;
      write_tail <= '0;
      open_watched <= '0;
    end else begin
      busy_q <= busy;
      if (pass.ctl.start) begin
        pass_q <= pass.ctl.pass;
        stopped <= 1'b0;
        writes <= '0;
      end
      if (pass.ctl.stop) stopped <= 1'b1;
      if (aw_fire) begin
        watched_queue[write_tail] <= aw_watched;
        write_tail <= write_tail + 4'd1;
        if (aw_watched && writes != 2'd3) writes <= writes + 2'd1;
      end
      if (wr.b_valid) write_head <= write_head + 4'd1;
      open_watched <= open_watched + 4'(aw_fire && aw_watched) - 4'(wr.b_valid && watched_queue[write_head]);
    end
  end

  assign own_buffer = (pass_q == PASS_S1) ? watched_aux : (pass_q == PASS_S2) && watched_work;

  always_comb begin
    if (rst_n) begin
      // S1 writes one aux beat per burst, S2 one work block per burst
      if (aw_fire && pass_q == PASS_S1) begin
        assert (aw_unit < 5'(AUX_BEATS) && wr.aw_len == '0);
      end
      if (aw_fire && pass_q == PASS_S2) begin
        assert (aw_unit >= 5'(AUX_BEATS) && aw_unit != 5'd31 && aw_unit[0] == 1'b0 && wr.aw_len == 8'd1);
      end
      if (aw_fire) assert (pass_q inside {PASS_S1, PASS_S2});

      // Each unit written at most once per pass
      if (aw_fire && aw_watched) assert (writes == '0);

      // No read of a unit while its write waits for B
      if (ar_fire && ar_watched) assert (open_watched == '0);

      // S2 reads only the aux buffer
      if (ar_fire && pass_q == PASS_S2) assert (ar_unit < 5'(AUX_BEATS));

      // S3 reads only the work buffer
      if (ar_fire && pass_q == PASS_S3) assert (ar_unit >= 5'(AUX_BEATS) && ar_unit != 5'd31);

      assume (watched < 5'(AUX_BEATS + 2 * WORK_BLOCKS));

      // A pass that was not stopped has written every unit of its buffer
      if (busy_q && !busy && !stopped && own_buffer) assert (writes == 2'd1);

      // Writes of both passes, a watched read and a stop fit in the proof depth
      cover (aw_fire && aw_watched && pass_q == PASS_S1);
      cover (aw_fire && aw_watched && pass_q == PASS_S2);
      cover (ar_fire && ar_watched && pass_q == PASS_S2);
      cover (busy_q && !busy && !stopped && pass_q == PASS_S1 && writes == 2'd1);
      cover (busy_q && !busy && !stopped && pass_q == PASS_S2 && writes == 2'd1);
      cover (busy_q && !busy && !stopped && pass_q == PASS_S3);
      cover (busy_q && !busy && stopped && b_owed == '0);

      // Idle means nothing outstanding
      if (IDLE_CHECK && !busy) begin
        assert (bursts == '0 && b_owed == '0 && !rd.ar_valid && !wr.aw_valid);
      end
    end
  end

endmodule
