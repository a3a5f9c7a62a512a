// Corner turn. Every processing read of a job goes through this unit, which
// streams the data to the datapath, and the writes of passes A, B, C, S1 and
// S2 come back through it. The pass parameters are registered at start and the
// reader, emitter and writer begin one cycle later. busy covers every read and
// every B response of the pass. The CS passes exist only in the CS build, and
// S3 runs as pass D.
module lip_ct
  import lip_pkg::*;
#(
    parameter int BUILD = BUILD_RD,
    parameter int LOG2_N = LOG2_N_MAX,
    parameter int RBUF_LOG2 = 8
) (
    input  logic             clk,
    input  logic             rst_n,
           lip_pass_if.unit  pass,
    output logic             busy,
           lip_rd_if.src     rd,
           lip_wr_if.src     wr,
           lip_stream_if.src rd_out,
           lip_stream_if.snk wr_in,
           lip_raw_if.src    raw,
           lip_evt_if.ct     evt
);

  localparam bit CS = BUILD == BUILD_CS;

  logic go;
  logic stop;
  pass_t pass_in;
  logic stop_late;

  pass_t pass_q;
  log2n_t log2_nr;
  log2n_t log2_np;
  logic [LOG2_N:0] chirp_len;
  logic replica;
  logic [LOG2_N-1:0] cell_pairs;
  logic [31:0] p0;
  addr_t work_base;
  addr_t rtable_base;
  addr_t atable_base;
  addr_t aux_base;
  addr_t ring_base;
  addr_t status_base;
  logic [4:0] log2_slots;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [8:0] reads_in_flight;
  logic [RBUF_LOG2:0] reserved;
  logic [8:0] writes_in_flight;
  /* verilator lint_on UNUSEDSIGNAL */

  logic rd_active;
  logic reads_idle;
  logic pop;
  logic [RBUF_LOG2:0] stored;
  beat_t pop_data;
  logic emit_active;
  logic wr_active;

  // Pass type as the parts see it
  always_comb begin
    pass_in = pass.ctl.pass;
    if (!CS && pass_in inside {PASS_T, PASS_S1, PASS_S2, PASS_S3}) pass_in = PASS_NONE;
    if (pass_in == PASS_S3) pass_in = PASS_D;
  end

  // Pass parameters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      go <= 1'b0;
      stop_late <= 1'b0;
      pass_q <= PASS_NONE;
    end else begin
      go <= pass.ctl.start && !pass.ctl.stop;
      stop_late <= go && pass.ctl.stop;
      if (pass.ctl.start) pass_q <= pass_in;
    end
  end

  always_ff @(posedge clk) begin
    if (pass.ctl.start) begin
      log2_nr <= pass.ctl.prm.log2_nr;
      log2_np <= pass.ctl.prm.log2_np;
      chirp_len <= pass.ctl.prm.chirp_len[LOG2_N:0];
      replica <= pass.ctl.prm.replica;
      cell_pairs <= LOG2_N'(((LOG2_N + 1)'(1) << pass.ctl.prm.log2_nr) -
                            pass.ctl.prm.chirp_len[LOG2_N:0] >> 1);
      if (pass_in == PASS_S1) cell_pairs <= LOG2_N'(((LOG2_N + 1)'(1) << pass.ctl.prm.log2_nr) >> 1);
      p0 <= pass.ctl.prm.p0;
      work_base <= pass.ctl.prm.work_base;
      rtable_base <= pass.ctl.prm.rtable_base;
      atable_base <= pass.ctl.prm.atable_base;
      aux_base <= pass.ctl.prm.aux_base;
      ring_base <= pass.ctl.ring.ring_base;
      status_base <= pass.ctl.ring.status_base;
      log2_slots <= pass.ctl.ring.log2_slots;
    end
  end

  // A stop in the cycle of go is seen again one cycle later, when the parts run
  assign stop = pass.ctl.stop || stop_late;

  lip_ct_rd #(
      .LOG2_N(LOG2_N),
      .RBUF_LOG2(RBUF_LOG2)
  ) u_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .go             (go),
      .stop           (stop),
      .pass           (pass_q),
      .log2_nr        (log2_nr),
      .log2_np        (log2_np),
      .chirp_len      (chirp_len),
      .replica        (replica),
      .cell_pairs     (cell_pairs),
      .p0_low         (p0[19:0]),
      .work_base      (work_base),
      .rtable_base    (rtable_base),
      .atable_base    (atable_base),
      .aux_base       (aux_base),
      .ring_base      (ring_base),
      .status_base    (status_base),
      .log2_slots     (log2_slots),
      .active         (rd_active),
      .idle_reads     (reads_idle),
      .reads_in_flight(reads_in_flight),
      .reserved       (reserved),
      .rd             (rd),
      .pop            (pop),
      .stored         (stored),
      .pop_data       (pop_data)
  );

  lip_ct_emit #(
      .CS(CS),
      .LOG2_N(LOG2_N),
      .RBUF_LOG2(RBUF_LOG2)
  ) u_emit (
      .clk       (clk),
      .rst_n     (rst_n),
      .go        (go),
      .stop      (stop),
      .pass      (pass_q),
      .log2_nr   (log2_nr),
      .log2_np   (log2_np),
      .chirp_len (chirp_len),
      .replica   (replica),
      .cell_pairs(cell_pairs),
      .p0        (p0),
      .reads_idle(reads_idle),
      .stored    (stored),
      .pop       (pop),
      .pop_data  (pop_data),
      .active    (emit_active),
      .slot_bad  (evt.slot_bad),
      .rd_out    (rd_out),
      .raw       (raw)
  );

  lip_ct_wr #(
      .CS    (CS),
      .LOG2_N(LOG2_N)
  ) u_wr (
      .clk             (clk),
      .rst_n           (rst_n),
      .go              (go),
      .stop            (stop),
      .pass            (pass_q),
      .log2_nr         (log2_nr),
      .log2_np         (log2_np),
      .cell_pairs      (cell_pairs),
      .work_base       (work_base),
      .aux_base        (aux_base),
      .active          (wr_active),
      .writes_in_flight(writes_in_flight),
      .wr              (wr),
      .wr_in           (wr_in)
  );

  assign busy = go || rd_active || emit_active || wr_active;

endmodule
