// Chirp scaling phases of pass S2. One geometry engine takes the Doppler
// bins in order and hands their seeds to one small FIFO per phase. The Φ1,
// Φ2 and Φ3 lanes then run on their own, because each follows its own point
// of the S2 chain (before FFT0, between the FFTs, after FFT1).
module lip_phgen_cs
  import lip_pkg::*;
  import lip_phgen_cs_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
           lip_pass_if.unit  pass,
    output logic             busy,
           lip_phasor_if.src phasor1,
           lip_phasor_if.src phasor2,
           lip_phasor_if.src phasor3
);

  localparam int PHASES = 3;
  localparam int SEED_DEPTH = 6;
  localparam int GEO_USED = 21;

  // Pass control
  logic start_q;
  logic flush;
  logic run;
  logic [PHASES-1:0] finished;
  log2n_t log2_nr;
  log2n_t log2_np;
  count_t chirp_len;
  count_t bin_count;
  logic [GEO_USED-1:0][31:0] geo;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      flush <= 1'b0;
      busy <= 1'b0;
    end else begin
      start_q <= pass.ctl.start;
      flush   <= pass.ctl.stop;
      if (pass.ctl.stop) busy <= 1'b0;
      else if (pass.ctl.start) busy <= pass.ctl.pass == PASS_S2;
      else if (run && &finished) busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || pass.ctl.stop || flush) begin
      run <= 1'b0;
    end else if (start_q) begin
      run <= pass.ctl.pass == PASS_S2;
    end else if (&finished) begin
      run <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start_q) begin
      log2_nr <= pass.ctl.prm.log2_nr;
      log2_np <= pass.ctl.prm.log2_np;
      chirp_len <= count_t'(pass.ctl.prm.chirp_len);
      bin_count <= count_t'(1) << pass.ctl.prm.log2_np;
      geo <= pass.ctl.prm.geo[GEO_USED-1:0];
    end
  end

  // Geometry engine, one bin at a time
  count_t engine_bin;
  logic running;
  logic slot_full;
  logic engine_start;
  logic engine_done;
  seeds_t engine_seeds;
  seeds_t slot_seeds;
  logic [PHASES-1:0] seed_in_ready;
  logic [PHASES-1:0] seed_valid;
  logic [PHASES-1:0] seed_ready;
  seeds_t lane_seed[PHASES];
  logic engine_rst_n;
  logic push;

  assign engine_rst_n = rst_n && run;
  assign engine_start = run && engine_bin != bin_count && !running && !slot_full;

  // The bin number moves only on done, so the engine may sample it in any
  // cycle of its run
  lip_phgen_cs_geo u_geo (
      .clk      (clk),
      .rst_n    (engine_rst_n),
      .start    (engine_start),
      .bin      (index_t'(engine_bin)),
      .log2_np  (log2_np),
      .log2_nr  (log2_nr),
      .chirp_len(chirp_len),
      .chirp_a  ({geo[1], geo[0]}),
      .beta     (geo[2]),
      .dc_frac  (geo[3]),
      .dc_ambig (geo[4][7:0]),
      .phase0   ({geo[6], geo[5]}),
      .phase1   ({geo[8], geo[7]}),
      .cell0    ({geo[10], geo[9]}),
      .eref     ({geo[12], geo[11]}),
      .sref     ({geo[14], geo[13]}),
      .cellref  ({geo[16], geo[15]}),
      .g_word   ({geo[18], geo[17]}),
      .w_word   ({geo[20], geo[19]}),
      .done     (engine_done),
      .seeds    (engine_seeds)
  );

  // The seeds wait in the slot until all three queues have room, and the next
  // bin starts once they have left
  assign push = run && slot_full && &seed_in_ready;

  always_ff @(posedge clk) begin
    if (!engine_rst_n) begin
      engine_bin <= '0;
      running <= 1'b0;
      slot_full <= 1'b0;
    end else begin
      if (engine_start) running <= 1'b1;
      if (engine_done) begin
        engine_bin <= engine_bin + 1'b1;
        running <= 1'b0;
        slot_full <= 1'b1;
      end else if (push) begin
        slot_full <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (engine_done) slot_seeds <= engine_seeds;
  end

  // Seed FIFOs and lanes
  for (genvar lane = 0; lane < PHASES; lane++) begin : g_seed
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(SEED_DEPTH+1)-1:0] seed_count;
    /* verilator lint_on UNUSEDSIGNAL */

    lip_fifo #(
        .WIDTH($bits(seeds_t)),
        .DEPTH(SEED_DEPTH)
    ) u_seed_fifo (
        .clk      (clk),
        .rst_n    (engine_rst_n),
        .in_valid (push),
        .in_ready (seed_in_ready[lane]),
        .in_data  (slot_seeds),
        .out_valid(seed_valid[lane]),
        .out_ready(seed_ready[lane]),
        .out_data (lane_seed[lane]),
        .count    (seed_count)
    );
  end

  lip_phgen_cs_lane #(
      .PHASE(1)
  ) u_lane1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (run),
      .log2_nr   (log2_nr),
      .bin_count (bin_count),
      .seed_valid(seed_valid[0]),
      .seed_ready(seed_ready[0]),
      .seed      (lane_seed[0]),
      .finished  (finished[0]),
      .phasor    (phasor1)
  );

  lip_phgen_cs_lane #(
      .PHASE(2)
  ) u_lane2 (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (run),
      .log2_nr   (log2_nr),
      .bin_count (bin_count),
      .seed_valid(seed_valid[1]),
      .seed_ready(seed_ready[1]),
      .seed      (lane_seed[1]),
      .finished  (finished[1]),
      .phasor    (phasor2)
  );

  lip_phgen_cs_lane #(
      .PHASE(3)
  ) u_lane3 (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (run),
      .log2_nr   (log2_nr),
      .bin_count (bin_count),
      .seed_valid(seed_valid[2]),
      .seed_ready(seed_ready[2]),
      .seed      (lane_seed[2]),
      .finished  (finished[2]),
      .phasor    (phasor3)
  );

endmodule
