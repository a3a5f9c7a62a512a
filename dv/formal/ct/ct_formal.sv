// Formal harness for lip_ct: block write-once and read/write ordering
module ct_formal
  import lip_pkg::*;
#(
    parameter int LOG2_NR = 3,
    parameter int LOG2_NP = 2,
    parameter int CHIRP = 4,
    // One pass type, or PASS_NONE for any of A to D
    parameter int PASS = PASS_NONE,
    // The idle rule is left out of the unbounded runs, where PDR does not
    // converge on it
    parameter bit IDLE_CHECK = 1'b1
) (
    input logic clk,

    // Free choices of the environment, new every cycle
    input logic any_start,
    input logic [2:0] any_pass,
    input logic any_stop,
    input logic any_ar_ready,
    input logic any_r_valid,
    input logic any_aw_ready,
    input logic any_w_ready,
    input logic any_b_valid,
    input logic any_out_ready,
    input logic any_in_valid,
    input logic [31:0] any_p0_in,
    input logic [1:0] any_watched
);

  localparam int LOG2_N = 3;
  localparam int RBUF_LOG2 = 3;
  localparam int BLOCKS = ((1 << LOG2_NR) - CHIRP) / 2 * (1 << LOG2_NP) / 4;
  localparam addr_t WORK_BASE = 40'h00_0000_1000;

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

  // Work block of an address, 7 outside the buffer
  function automatic logic [2:0] block_of(addr_t addr);
    return (addr >= WORK_BASE && addr < WORK_BASE + 40'(BLOCKS * 64)) ? 3'((addr - WORK_BASE) >> 6) : 3'd7;
  endfunction

  // Constants chosen by the solver. They are taken from free inputs in the
  // reset cycle, because zinit would otherwise tie a self-holding register
  // to zero.
  logic [31:0] any_p0;
  logic [ 1:0] watched;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_p0  <= any_p0_in;
      watched <= any_watched;
    end
  end

  // Pass control, a new pass only once the unit is idle
  logic  started;
  pass_t pass_choice;

  always_comb begin
    unique case (any_pass)
      3'd0: pass_choice = PASS_A;
      3'd1: pass_choice = PASS_B;
      3'd2: pass_choice = PASS_C;
      default: pass_choice = PASS_D;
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
  logic [7:0] burst_watched;
  logic [2:0] burst_head;
  logic [2:0] burst_tail;
  logic [3:0] bursts;
  logic [7:0] beat;
  logic ar_fire;
  logic ar_watched;
  logic r_end;

  assign ar_fire = rd.ar_valid && rd.ar_ready;
  assign ar_watched = block_of(rd.ar_addr) == 3'(watched);
  assign rd.ar_ready = any_ar_ready;
  assign rd.r_valid = any_r_valid && (bursts != '0);
  assign rd.r_last = rd.r_valid && (beat == burst_len[burst_head]);
  // Data are held at zero because no property depends on them. The status
  // check still sees good and bad slots, since P0 is free.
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
        burst_watched[burst_tail] <= ar_watched;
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


  // One watched block, chosen by the solver
  pass_t pass_q;
  logic stopped;
  logic busy_q;
  logic [1:0] writes;
  logic read_done;
  logic write_open;
  logic [3:0] open_watched;
  logic watched_queue[16];
  logic [3:0] write_head;
  logic [3:0] write_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_q <= PASS_NONE;
      stopped <= 1'b0;
      busy_q <= 1'b0;
      writes <= '0;
      read_done <= 1'b0;
      write_head <= '0;
      write_tail <= '0;
      open_watched <= '0;
    end else begin
      busy_q <= busy;
      if (pass.ctl.start) begin
        pass_q <= pass.ctl.pass;
        stopped <= 1'b0;
        writes <= '0;
        read_done <= 1'b0;
      end
      if (pass.ctl.stop) stopped <= 1'b1;
      if (r_end && burst_watched[burst_head] && pass_q inside {PASS_B, PASS_C, PASS_D}) begin
        read_done <= 1'b1;
      end
      if (aw_fire) begin
        watched_queue[write_tail] <= block_of(wr.aw_addr) == 3'(watched);
        write_tail <= write_tail + 4'd1;
        if (block_of(wr.aw_addr) == 3'(watched)) writes <= writes + 2'd1;
      end
      if (wr.b_valid) write_head <= write_head + 4'd1;
      open_watched <= open_watched + 4'(aw_fire && block_of(
          wr.aw_addr
      ) == 3'(watched)) - 4'(wr.b_valid && watched_queue[write_head]);
    end
  end

  always_comb begin
    if (rst_n) begin
      // Writes go to blocks of the work buffer, once each, after their read
      if (aw_fire) assert (block_of(wr.aw_addr) != 3'd7);
      if (aw_fire) assert (pass_q inside {PASS_A, PASS_B, PASS_C});
      if (aw_fire && block_of(wr.aw_addr) == 3'(watched)) assert (writes == '0);
      if (aw_fire && block_of(wr.aw_addr) == 3'(watched) && pass_q inside {PASS_B, PASS_C}) begin
        assert (read_done);
      end

      // Block passes read only the work buffer
      if (ar_fire && pass_q inside {PASS_B, PASS_C, PASS_D}) assert (block_of(rd.ar_addr) != 3'd7);

      // No read of a block while its write waits for B
      if (ar_fire && block_of(rd.ar_addr) == 3'(watched)) assert (open_watched == '0);

      // A pass that was not stopped has written every block
      if (busy_q && !busy && !stopped && pass_q inside {PASS_A, PASS_B, PASS_C}) begin
        assert (writes == 2'd1);
      end

      assume (32'(watched) < BLOCKS);

      // Whole passes fit in the proof depth
      cover (busy_q && !busy && !stopped && pass_q == PASS_A && writes == 2'd1);
      cover (busy_q && !busy && !stopped && pass_q == PASS_B && writes == 2'd1);
      cover (busy_q && !busy && !stopped && pass_q == PASS_C && writes == 2'd1);
      cover (busy_q && !busy && !stopped && pass_q == PASS_D);
      cover (busy_q && !busy && stopped && b_owed == '0);

      // Idle means nothing outstanding
      if (IDLE_CHECK && !busy) begin
        assert (bursts == '0 && b_owed == '0 && !rd.ar_valid && !wr.aw_valid);
      end
    end
  end

endmodule
