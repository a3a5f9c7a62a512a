// Assertions on lip_ct, bound into every instance
`ifndef SYNTHESIS
// The pass, work area and response inputs feed only the per-block tracking,
// which is not generated at full size
/* verilator lint_off UNUSEDSIGNAL */
module lip_ct_chk
  import lip_pkg::*;
#(
    parameter int LOG2_N = LOG2_N_MAX,
    parameter int RBUF_LOG2 = 8,
    // Per-block bookkeeping only up to this many blocks
    parameter int TRACK_LOG2 = 16
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic stop,
    input pass_t pass,
    input logic busy,
    input addr_t work_base,
    input addr_t aux_base,
    input logic [LOG2_N-1:0] cell_pairs,
    input log2n_t log2_nr,
    input log2n_t log2_np,

    input logic ar_valid,
    input logic ar_ready,
    input addr_t ar_addr,
    input axi_len_t ar_len,
    input logic r_valid,
    input logic r_last,
    input logic [8:0] reads_in_flight,
    input logic reader_active,
    input logic [RBUF_LOG2:0] reserved,
    input logic [RBUF_LOG2:0] stored,

    input logic     aw_valid,
    input logic     aw_ready,
    input addr_t    aw_addr,
    input axi_len_t aw_len,
    input logic     w_valid,
    input logic     w_ready,
    input beat_t    w_data,
    input strb_t    w_strb,
    input logic     w_last,
    input logic     b_valid,

    input logic out_valid,
    input logic out_ready,
    input logic out_last,
    input tag_t out_tag,
    input logic out_stopping,

    input logic [3:0] wcb_write,
    input logic [LOG2_N-2:0] wcb_write_addr,
    input logic [3:0] wcb_read,
    input logic [LOG2_N-2:0] wcb_read_addr,
    input logic wcb_hold,
    input logic [1:0] wcb_hold_line,
    input logic pipe_push,
    input logic out_in_ready,
    input logic w_push,
    input logic w_fifo_in_ready
);

  localparam int RBUF_DEPTH = 1 << RBUF_LOG2;
  localparam int WORDS = 1 << (LOG2_N - 1);
  localparam int BLOCK_W = 2 * LOG2_N - 2;
  localparam bit TRACK = BLOCK_W <= TRACK_LOG2;
  localparam int BLOCKS = TRACK ? (1 << BLOCK_W) : 1;

  // Handshakes
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_valid && !ar_ready |=> ar_valid && $stable(
      ar_addr
  ) && $stable(
      ar_len
  ));
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready && !stop |=> out_valid && $stable(
      out_last
  ) && $stable(
      out_tag
  ));
  a_out_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) out_stopping |-> !out_valid);

  // Write port
  lip_wr_chk u_wr_chk (
      .clk(clk),
      .rst_n(rst_n),
      .aw_valid(aw_valid),
      .aw_ready(aw_ready),
      .aw_addr(aw_addr),
      .aw_len(aw_len),
      .w_valid(w_valid),
      .w_ready(w_ready),
      .w_data(w_data),
      .w_strb(w_strb),
      .w_last(w_last),
      .b_valid(b_valid)
  );

  // Return buffer reservation
  a_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= (RBUF_LOG2 + 1)'(RBUF_DEPTH));
  a_stored :
  assert property (@(posedge clk) disable iff (!rst_n) stored <= reserved);
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    9'(reserved) >= reads_in_flight + 9'(stored));
  a_no_stray_r :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> reads_in_flight != '0);
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_push |-> out_in_ready);
  a_w_room :
  assert property (@(posedge clk) disable iff (!rst_n) w_push |-> w_fifo_in_ready);

  // Busy covers every read and write response
  a_idle_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    !busy |-> reads_in_flight == '0 && !ar_valid && !aw_valid && !w_valid);
  a_no_issue_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> !r_valid);

  // Bursts and B responses outstanding, counted here rather than taken from the unit
  logic [9:0] reads_open;
  logic [9:0] writes_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open  <= '0;
      writes_open <= '0;
    end else begin
      reads_open  <= reads_open + 10'(ar_valid && ar_ready) - 10'(r_valid && r_last);
      writes_open <= writes_open + 10'(aw_valid && aw_ready) - 10'(b_valid);
    end
  end

  a_idle_responses :
  assert property (@(posedge clk) disable iff (!rst_n)
    !busy |-> reads_open == '0 && writes_open == '0);

  // Invariants of the unbounded idle proof
  a_reads_counted :
  assert property (@(posedge clk) disable iff (!rst_n) reads_open == 10'(reads_in_flight));
  a_reader_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
    !reader_active |-> !ar_valid && reads_in_flight == '0);

  // WCB entries: written once, read out, then refilled
  logic [3:0][WORDS-1:0] wcb_full;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      // At full size this clears 4 x 8192 flags in one go, which is fine in a checker
      /* verilator lint_off WIDTHCONCAT */
      wcb_full <= '0;
      /* verilator lint_on WIDTHCONCAT */
    end else begin
      for (int i = 0; i < 4; i++) begin
        if (wcb_write[i]) wcb_full[i][wcb_write_addr] <= 1'b1;
      end
      for (int i = 0; i < 4; i++) begin
        if (wcb_read[i]) wcb_full[i][wcb_read_addr] <= 1'b0;
      end
    end
  end

  // The flags at the two addresses are public signals, so that Verilator
  // samples two bits for the assertions instead of the whole flag array.
  for (genvar i = 0; i < 4; i++) begin : g_wcb
    logic write_full  /* verilator public_flat_rd */;
    logic read_full  /* verilator public_flat_rd */;

    assign write_full = wcb_full[i][wcb_write_addr];
    assign read_full  = wcb_full[i][wcb_read_addr];

    a_wcb_refill :
    assert property (@(posedge clk) disable iff (!rst_n) wcb_write[i] |-> !write_full);
    a_wcb_drain :
    assert property (@(posedge clk) disable iff (!rst_n) wcb_read[i] |-> read_full);
  end

  // A held write retires on a line that is neither read nor written anew
  a_wcb_hold_port :
  assert property (@(posedge clk) disable iff (!rst_n) wcb_hold |-> !wcb_read[wcb_hold_line]);
  a_wcb_hold_alone :
  assert property (@(posedge clk) disable iff (!rst_n) wcb_hold |-> !wcb_write[wcb_hold_line]);

  // Every block written once per pass, never before its read, never read while written
  if (TRACK) begin : g_track
    logic [BLOCKS-1:0] written;
    logic [BLOCKS-1:0] read_done;
    logic [BLOCKS-1:0] write_open;
    logic [BLOCKS-1:0] aux_open;
    logic [BLOCK_W-1:0] read_queue[RBUF_DEPTH];
    logic [BLOCK_W-1:0] write_queue[512];
    logic write_queue_aux[512];
    logic [RBUF_LOG2-1:0] read_head;
    logic [RBUF_LOG2-1:0] read_tail;
    logic [8:0] write_head;
    logic [8:0] write_tail;
    logic [BLOCK_W:0] write_total;
    logic stopped;
    pass_t pass_q;
    logic block_pass;
    logic writes_pass;
    logic [BLOCK_W-1:0] ar_block;
    logic [BLOCK_W-1:0] aw_block;
    logic [BLOCK_W:0] blocks;

    // S1 writes one-beat blocks of the auxiliary buffer
    assign ar_block = BLOCK_W'((ar_addr - work_base) >> 6);
    assign aw_block = (pass_q == PASS_S1) ? BLOCK_W'((aw_addr - aux_base) >> 5) :
        BLOCK_W'((aw_addr - work_base) >> 6);
    assign block_pass = pass_q inside {PASS_B, PASS_C, PASS_D, PASS_S3};
    assign writes_pass = pass_q inside {PASS_A, PASS_B, PASS_C, PASS_S1, PASS_S2};
    assign blocks = (pass_q == PASS_S1) ? (BLOCK_W + 1)'(1) << (5'(log2_nr) + 5'(log2_np) - 5'd2) :
        (BLOCK_W + 1)'(cell_pairs) << (log2_np - log2n_t'(2));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        /* verilator lint_off WIDTHCONCAT */
        write_open <= '0;
        aux_open <= '0;
        /* verilator lint_on WIDTHCONCAT */
        write_head <= '0;
        write_tail <= '0;
        read_head <= '0;
        read_tail <= '0;
        pass_q <= PASS_NONE;
        stopped <= 1'b0;
      end else begin
        if (start) begin
          /* verilator lint_off WIDTHCONCAT */
          written <= '0;
          read_done <= '0;
          /* verilator lint_on WIDTHCONCAT */
          write_total <= '0;
          stopped <= 1'b0;
          pass_q <= pass;
        end
        if (stop) stopped <= 1'b1;

        if (ar_valid && ar_ready) begin
          read_queue[read_tail] <= ar_block;
          read_tail <= read_tail + RBUF_LOG2'(1);
        end
        if (r_valid && r_last) begin
          if (block_pass) read_done[read_queue[read_head]] <= 1'b1;
          read_head <= read_head + RBUF_LOG2'(1);
        end

        if (aw_valid && aw_ready) begin
          written[aw_block] <= 1'b1;
          if (pass_q == PASS_S1) aux_open[aw_block] <= 1'b1;
          else write_open[aw_block] <= 1'b1;
          write_total <= write_total + (BLOCK_W + 1)'(1);
          write_queue[write_tail] <= aw_block;
          write_queue_aux[write_tail] <= pass_q == PASS_S1;
          write_tail <= write_tail + 9'd1;
        end
        if (b_valid) begin
          if (write_queue_aux[write_head]) aux_open[write_queue[write_head]] <= 1'b0;
          else write_open[write_queue[write_head]] <= 1'b0;
          write_head <= write_head + 9'd1;
        end
      end
    end

    // Writes stay in the buffer of the pass, reads in the buffer they need
    addr_t aw_offset;
    addr_t ar_work_offset;
    addr_t ar_aux_offset;
    addr_t aux_bytes;

    assign aw_offset = aw_addr - ((pass_q == PASS_S1) ? aux_base : work_base);
    assign ar_work_offset = ar_addr - work_base;
    assign ar_aux_offset = ar_addr - aux_base;
    assign aux_bytes = addr_t'(32) << (5'(log2_nr) + 5'(log2_np) - 5'd2);

    a_write_pass :
    assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> writes_pass);
    a_write_in_buffer :
    assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && aw_ready |-> aw_offset < (addr_t'(blocks) << ((pass_q == PASS_S1) ? 5 : 6)));
    a_s1_burst :
    assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && aw_ready && pass_q == PASS_S1 |-> aw_len == '0);
    a_block_burst :
    assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && aw_ready && pass_q != PASS_S1 |-> aw_len == axi_len_t'(1) && aw_offset[5:0] == '0);
    a_read_aux :
    assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && ar_ready && pass_q == PASS_S2 |-> ar_aux_offset < aux_bytes);
    a_read_work :
    assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && ar_ready && block_pass |-> ar_work_offset < (addr_t'(blocks) << 6));

    a_write_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && aw_ready |-> !written[aw_block]);
    a_write_after_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid && aw_ready && pass_q inside {PASS_B, PASS_C} |-> read_done[aw_block]);

    // Any read that lands in the work or aux area, in whichever pass
    logic [BLOCK_W-1:0] ar_aux_unit;
    logic [BLOCK_W-1:0] ar_aux_last;

    assign ar_aux_unit = BLOCK_W'(ar_aux_offset >> 5);
    assign ar_aux_last = ar_aux_unit + BLOCK_W'(ar_len);

    a_read_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && ar_ready && pass_q != PASS_S1 && ar_work_offset < (addr_t'(blocks) << 6) |->
        !write_open[ar_block]);
    a_read_after_aux_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid && ar_ready && ar_aux_offset < aux_bytes |->
        !aux_open[ar_aux_unit] && !aux_open[ar_aux_last]);
    a_every_block :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        busy
    ) && writes_pass && !stopped |-> write_total == blocks);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind lip_ct lip_ct_chk #(
    .LOG2_N(LOG2_N),
    .RBUF_LOG2(RBUF_LOG2)
) u_ct_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (pass.ctl.start),
    .stop           (pass.ctl.stop),
    .pass           (pass_in),
    .busy           (busy),
    .work_base      (work_base),
    .aux_base       (aux_base),
    .cell_pairs     (cell_pairs),
    .log2_nr        (log2_nr),
    .log2_np        (log2_np),
    .ar_valid       (rd.ar_valid),
    .ar_ready       (rd.ar_ready),
    .ar_addr        (rd.ar_addr),
    .ar_len         (rd.ar_len),
    .r_valid        (rd.r_valid),
    .r_last         (rd.r_last),
    .reads_in_flight(reads_in_flight),
    .reader_active  (rd_active),
    .reserved       (reserved),
    .stored         (stored),
    .aw_valid       (wr.aw_valid),
    .aw_ready       (wr.aw_ready),
    .aw_addr        (wr.aw_addr),
    .aw_len         (wr.aw_len),
    .w_valid        (wr.w_valid),
    .w_ready        (wr.w_ready),
    .w_data         (wr.w_data),
    .w_strb         (wr.w_strb),
    .w_last         (wr.w_last),
    .b_valid        (wr.b_valid),
    .out_valid      (rd_out.valid),
    .out_ready      (rd_out.ready),
    .out_last       (rd_out.last),
    .out_tag        (rd_out.tag),
    .out_stopping   (u_emit.stopping),
    .wcb_write      (u_wr.u_wcb.write_enable),
    .wcb_write_addr (u_wr.u_wcb.word),
    .wcb_read       (u_wr.u_wcb.read_enable),
    .wcb_read_addr  (u_wr.u_wcb.read_addr),
    .wcb_hold       (u_wr.u_wcb.hold_valid),
    .wcb_hold_line  (u_wr.u_wcb.hold_line),
    .pipe_push      (u_emit.pipe_push),
    .out_in_ready   (u_emit.out_in_ready),
    .w_push         (u_wr.push),
    .w_fifo_in_ready(u_wr.fifo_in_ready)
);
`endif
