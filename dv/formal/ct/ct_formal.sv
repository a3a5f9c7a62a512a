// Formal harness for lip_ct, both builds: block write-once and read/write ordering
module ct_formal
  import lip_pkg::*;
#(
    parameter int BUILD = BUILD_RD,
    parameter int LOG2_NR = 3,
    parameter int LOG2_NP = 2,
    parameter int CHIRP = 4,
    parameter int RBUF_LOG2 = 3,
    // One pass type, or PASS_NONE for any pass of the build
    parameter int PASS = PASS_NONE,
    // Read side of the idle rule with its invariants, proved on its own by
    // induction, instead of the bounded checks
    parameter bit IDLE_PROOF = 1'b0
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
    input logic [4:0] any_watched,
    input logic [3:0] any_entry
);

  localparam bit CS = BUILD == BUILD_CS;
  localparam int LOG2_N = 3;
  localparam int WORK_BLOCKS = ((1 << LOG2_NR) - CHIRP) / 2 * (1 << LOG2_NP) / 4;
  localparam int AUX_UNITS = CS ? (1 << LOG2_NR) * (1 << LOG2_NP) / 4 : 0;
  localparam int UNITS = AUX_UNITS + 2 * WORK_BLOCKS;
  localparam logic [4:0] OUTSIDE = 5'd31;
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
      .BUILD(BUILD),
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

  // Both buffers are counted in 32-byte units, the size of an S1 write. Aux
  // units come first, and work block b is units AUX_UNITS + 2b and + 2b + 1.
  function automatic logic [4:0] unit_of(addr_t addr);
    if (addr >= AUX_BASE && addr < AUX_BASE + 40'(AUX_UNITS * 32))
      return 5'((addr - AUX_BASE) >> 5);
    if (addr >= WORK_BASE && addr < WORK_BASE + 40'(WORK_BLOCKS * 64)) begin
      return 5'(AUX_UNITS) + 5'((addr - WORK_BASE) >> 5);
    end
    return OUTSIDE;
  endfunction

  function automatic logic in_aux(logic [4:0] unit);
    return unit < 5'(AUX_UNITS);
  endfunction

  function automatic logic in_work(logic [4:0] unit);
    return unit >= 5'(AUX_UNITS) && unit < 5'(UNITS);
  endfunction

  // Constants chosen by the solver. They are taken from free inputs in the
  // reset cycle, because zinit would otherwise tie a self-holding register
  // to zero.
  logic [31:0] any_p0;
  logic [4:0] watched;
  logic [1:0] entry_line;
  logic [LOG2_N-2:0] entry_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_p0 <= any_p0_in;
      watched <= any_watched;
      entry_line <= any_entry[LOG2_N:LOG2_N-1];
      entry_word <= any_entry[LOG2_N-2:0];
    end
  end

  // Pass control, a new pass only once the unit is idle. Like lip_seq, the
  // harness stops a pass at most once.
  logic  started;
  logic  stopped;
  pass_t pass_choice;

  always_comb begin
    unique case (any_pass)
      2'd0: pass_choice = CS ? PASS_S1 : PASS_A;
      2'd1: pass_choice = CS ? PASS_S2 : PASS_B;
      2'd2: pass_choice = CS ? PASS_S3 : PASS_C;
      default: pass_choice = CS ? PASS_S3 : PASS_D;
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
      end else if (any_stop && busy && !pass.ctl.stop && !stopped) begin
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
  logic [8:0] bursts;
  logic [7:0] beat;
  logic ar_fire;
  logic [4:0] ar_unit;
  logic ar_watched;
  logic r_end;

  assign ar_fire = rd.ar_valid && rd.ar_ready;
  assign ar_unit = unit_of(rd.ar_addr);
  assign ar_watched = ar_unit != OUTSIDE && watched >= ar_unit &&
      6'(watched) <= 6'(ar_unit) + 6'(rd.ar_len);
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
      bursts <= bursts + 9'(ar_fire) - 9'(r_end);
    end
  end

  // Memory writes: a B response only for a burst whose W beats are all in
  logic [3:0] b_owed;
  logic w_end;
  logic aw_fire;
  logic [4:0] aw_unit;
  logic aw_watched;

  assign aw_fire = wr.aw_valid && wr.aw_ready;
  assign aw_unit = unit_of(wr.aw_addr);
  assign aw_watched = aw_unit != OUTSIDE && watched >= aw_unit &&
      6'(watched) <= 6'(aw_unit) + 6'(wr.aw_len);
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

  // Writes and reads of the watched unit. Open writes are counted across
  // passes, so a read in one pass is also checked against the writes of the
  // pass before it.
  pass_t pass_q;
  logic busy_q;
  logic [1:0] writes;
  logic read_done;
  logic [3:0] open_watched;
  logic watched_queue[16];
  logic [3:0] write_head;
  logic [3:0] write_tail;
  logic write_pass;
  logic block_pass;
  logic own_buffer;

  assign write_pass = pass_q inside {PASS_A, PASS_B, PASS_C, PASS_S1, PASS_S2};
  assign block_pass = pass_q inside {PASS_B, PASS_C, PASS_D, PASS_S3};
  assign own_buffer = (pass_q == PASS_S1) ? in_aux(watched) : write_pass && in_work(watched);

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
      if (r_end && burst_watched[burst_head] && block_pass) read_done <= 1'b1;
      if (aw_fire) begin
        watched_queue[write_tail] <= aw_watched;
        write_tail <= write_tail + 4'd1;
        if (aw_watched && writes != 2'd3) writes <= writes + 2'd1;
      end
      if (wr.b_valid) write_head <= write_head + 4'd1;
      open_watched <= open_watched + 4'(aw_fire && aw_watched) -
          4'(wr.b_valid && watched_queue[write_head]);
    end
  end

  // One entry of the write-combining buffer, chosen by the solver: filled
  // only when empty and drained only when full
  logic [3:0] wcb_write;
  logic [3:0] wcb_read;
  logic [LOG2_N-2:0] wcb_write_word;
  logic [LOG2_N-2:0] wcb_read_word;
  logic entry_write;
  logic entry_read;
  logic entry_full;

  assign wcb_write = dut.u_wr.u_wcb.write_enable;
  assign wcb_read = dut.u_wr.u_wcb.read_enable;
  assign wcb_write_word = dut.u_wr.u_wcb.word;
  assign wcb_read_word = dut.u_wr.u_wcb.read_addr;
  assign entry_write = wcb_write[entry_line] && wcb_write_word == entry_word;
  assign entry_read = wcb_read[entry_line] && wcb_read_word == entry_word;

  always_ff @(posedge clk) begin
    if (!rst_n || pass.ctl.start) entry_full <= 1'b0;
    else if (entry_write) entry_full <= 1'b1;
    else if (entry_read) entry_full <= 1'b0;
  end

  // Reader states, for the invariants of the idle proof. The encodings of
  // ST_IDLE, ST_SETUP and ST_DRAIN in lip_ct_rd are repeated here, because
  // the frontend does not take an enum constant by hierarchical name.
  localparam logic [3:0] READER_IDLE = 4'd0;
  localparam logic [3:0] READER_SETUP = 4'd1;
  localparam logic [3:0] READER_DRAIN = 4'd10;

  logic [3:0] reader_state;
  logic reader_parked;

  assign reader_state  = dut.u_rd.state;
  assign reader_parked = reader_state == READER_IDLE || reader_state == READER_SETUP;

  always_comb begin
    if (rst_n) begin
      if (IDLE_PROOF) begin
        // Idle means no read outstanding
        if (!busy) assert (bursts == '0 && !rd.ar_valid);

        // Invariants that make the rule inductive
        assert (bursts == dut.u_rd.reads_in_flight);
        assert (reader_state <= READER_DRAIN);
        if (reader_parked) assert (!rd.ar_valid && dut.u_rd.reads_in_flight == '0);
      end else begin
        // S1 writes one aux unit per burst, the other passes one work block
        if (aw_fire) assert (write_pass);
        if (aw_fire && pass_q == PASS_S1) assert (in_aux(aw_unit) && wr.aw_len == '0);
        if (aw_fire && pass_q != PASS_S1) begin
          assert (in_work(aw_unit) && aw_unit[0] == 1'b0 && wr.aw_len == 8'd1);
        end

        // Each unit written at most once per pass, in B and C after its read
        if (aw_fire && aw_watched) assert (writes == '0);
        if (aw_fire && aw_watched && pass_q inside {PASS_B, PASS_C}) assert (read_done);

        // Each pass reads only the buffer it needs
        if (ar_fire && pass_q == PASS_S2) assert (in_aux(ar_unit));
        if (ar_fire && block_pass) assert (in_work(ar_unit));

        // Buffer entry refilled only after its drain
        if (entry_write) assert (!entry_full);
        if (entry_read) assert (entry_full);

        // No read of a unit while its write waits for B
        if (ar_fire && ar_watched) assert (open_watched == '0);

        // A pass that was not stopped has written every unit of its buffer
        if (busy_q && !busy && !stopped && own_buffer) assert (writes == 2'd1);

        // Idle means no write outstanding
        if (!busy) assert (b_owed == '0 && !wr.aw_valid);
      end

      assume (watched < 5'(UNITS));

      // Whole passes and a stopped one fit in the proof depth
      if (!CS) begin
        cover (busy_q && !busy && !stopped && pass_q == PASS_A && writes == 2'd1);
        cover (busy_q && !busy && !stopped && pass_q == PASS_B && writes == 2'd1);
        cover (busy_q && !busy && !stopped && pass_q == PASS_C && writes == 2'd1);
        cover (busy_q && !busy && !stopped && pass_q == PASS_D);
      end else begin
        cover (busy_q && !busy && !stopped && pass_q == PASS_S1 && writes == 2'd1);
        cover (busy_q && !busy && !stopped && pass_q == PASS_S2 && writes == 2'd1);
        cover (busy_q && !busy && !stopped && pass_q == PASS_S3);
      end
      cover (busy_q && !busy && stopped && b_owed == '0);
    end
  end

endmodule
