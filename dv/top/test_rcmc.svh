// RD scenes with range cell migration against the reference model

// Scene variants, as enum tb_scene_variant in tb_scene.h
localparam int SceneMigration = 0;
localparam int SceneEdge = 1;
localparam int SceneCentroidHigh = 2;
localparam int SceneCentroidLow = 3;
localparam int SceneSaturate = 4;
localparam int SceneShortPulse = 5;

// Shift the acceptance scene must reach at the edges of its Doppler band
localparam real AcceptanceShiftMinCells = 10.0;

// Point scene, timed from the first pass start to the completion interrupt
// while the digitizers collect, and then measured. The rate checks are
// counted apart, so that test-top-rate reads its own result from the same
// run. With both channels streaming without pause the run has no rate limit,
// and channel 0 gets a longer ring for the pulses it takes during pass A.
task test_point_rate(int log2_default, int mode);
  tb_job job;
  tb_record_t record;
  logic [31:0] status;
  logic [31:0] p0;
  int slot;
  int log2_size;
  int log2_slots;
  int passed_before;
  int failed_before;
  int rate_passed;
  int rate_failed;
  longint cycles;
  longint mismatches;
  real cycles_per_pixel;
  string traffic;

  log2_size = log2_default;
  void'($value$plusargs("size=%d", log2_size));
  collect_select(mode);
  log2_slots = collect_mode == CollectFull ? log2_size + 3 : log2_size + 1;
  set_watchdog(16 * (longint'(1) << (2 * log2_size)) + 2_000_000);
  p0 = 32'hFFFF_FF00;
  memory_timing_default();
  reset_all(8);
  tb_chain_variant(SceneMigration);
  if (tb_chain_setup(
          0,
          0,
          0,
          log2_size,
          log2_size,
          log2_slots,
          p0,
          RING0,
          STATUS0,
          WORK,
          OUTPUT,
          TABLES,
          seed
      ) != 0)
    check(0, "model setup failed");
  job = chain_job(0, log2_size, p0);
  void'(tb_chain_shifts("report"));
  if (log2_size == 11)
    check(tb_chain_shifts("in_band") > AcceptanceShiftMinCells, $sformatf(
          "shift at the band edges %.2f cells, wanted over %.0f",
          tb_chain_shifts(
              "in_band"
          ),
          AcceptanceShiftMinCells
          ));
  check(tb_chain_shifts("start") > 0 && tb_chain_shifts("end") > 0,
        "taps run off both ends of some line");
  collect_segment(log2_size, log2_slots, p0);

  // Passes B and C overwrite the work buffer in place, so the memory model
  // keeps a copy of it at the first read of each
  mem.snapshot_area(WORK, longint'(job.valid_cells()) * job.pulses() * 8, 2);
  reg_write("IRQ_ENABLE", put("IRQ_STATUS.JOB_DONE", 1) | put("IRQ_STATUS.JOB_ERROR", 1));
  collect_prepare(log2_size, log2_slots, p0);

  // Rate
  fork
    collect_channel(0);
    collect_channel(1);
    begin
      submit_expect(job, 0, slot);
      collect_time_job(log2_size, cycles);
      collect_stop = 1;
    end
  join
  cycles_per_pixel = real'(cycles) / real'(longint'(1) << (2 * log2_size));
  if (collect_mode == CollectFull) begin
    $display("%s: %0d x %0d RD job in %0d cycles, %.3f cycles per pixel", test_name,
             1 << log2_size, 1 << log2_size, cycles, cycles_per_pixel);
    check(irq, "job ended");
  end else begin
    traffic = "";
    if (collect_mode != CollectOff) traffic = " while both channels collect";
    $display("rate: %0d x %0d RD job in %0d cycles, %.3f cycles per pixel%s", 1 << log2_size,
             1 << log2_size, cycles, cycles_per_pixel, traffic);
    passed_before = passed;
    failed_before = failed;
    check(irq && cycles_per_pixel <= CyclesPerPixelMax, $sformatf(
          "%.3f cycles per pixel on %0d x %0d, limit %.1f",
          cycles_per_pixel,
          1 << log2_size,
          1 << log2_size,
          CyclesPerPixelMax
          ));
    reg_read("IRQ_STATUS", status);
    check_equal(get("IRQ_STATUS.JOB_DONE", status), 1, "JOB_DONE raised");
    rate_passed = passed - passed_before;
    rate_failed = failed - failed_before;
    passed = passed_before;
    failed = failed_before;
    $display("rate: %0d passed, %0d failed", rate_passed, rate_failed);
  end
  collect_finish();

  // Passes A and B against the copies, C and D against memory
  check(mem.snapshots_taken == 2, $sformatf(
        "%0d copies of the work buffer taken, 2 wanted", mem.snapshots_taken));
  for (int i = 0; i < 6; i++) begin
    if (rd_program[i] == 2 || rd_program[i] == 4)
      mismatches = tb_chain_pass_snapshot(rd_program[i], rd_program[i] == 2 ? 0 : 1);
    else mismatches = tb_chain_pass(rd_program[i], 1);
    $display("%s: pass %s against the model, %0d words differ", test_name,
             pass_names[rd_program[i]], mismatches);
    check(mismatches == 0, $sformatf(
          "pass %s after the job: %0d words differ from the model",
          pass_names[rd_program[i]],
          mismatches
          ));
  end
  pop_record(record);
  check_equal(record.status, put("DONE_STATUS.SHIFT_SAT", 32'(tb_chain_get("shift_saturated"))),
              "record status against the model");
  check(tb_chain_measure(1) == 0, "image measures");
  check_figures(1);
endtask

// Random scene whose outer bins shift by about 54 cells, every bin passed by
// the window, so many taps fall off the end of their line
task test_rcmc_edge();
  test_chain(1, 9, 1, SceneEdge);
  check(tb_chain_shifts("largest") > 32.0, $sformatf(
        "largest shift %.2f cells, wanted over 32", tb_chain_shifts("largest")));
  check(tb_chain_shifts("start") > 0, "taps run off the start of some line");
  check(tb_chain_shifts("end") > 0, "taps run off the end of some line");
  check(tb_chain_get("shift_saturated") == 0, "scene stays inside the 64-cell limit");
endtask

// Largest error of the centroid estimate that we accept from a point scene
localparam real CentroidToleranceFraction = 0.02;

// Firmware at the hold after pass A: the summed DCE results give the
// centroid, which goes to the job with its AZ_START by UPDATE. The model
// makes the same estimate from its own sums.
task update_centroid(tb_job job, int slot);
  longint re;
  longint im;
  real error;
  int fraction;
  int ambiguity;
  int start;
  int reason;
  bit ok;

  read_dce(job, re, im);
  check_equal(re, tb_chain_get("dce_re"), "real part of the summed DCE results");
  check_equal(im, tb_chain_get("dce_im"), "imaginary part of the summed DCE results");
  tb_chain_centroid(re, im, fraction, ambiguity, start);
  error = tb_chain_model_centroid();
  check(finite(error) && magnitude(error) < CentroidToleranceFraction, $sformatf(
        "centroid estimate %.5f PRF off the scene, limit %.2f", error, CentroidToleranceFraction));
  check_equal(32'(fraction), 32'(tb_chain_get("geo3")), "DC_FRAC of the firmware and the model");
  check_equal(32'(ambiguity), 32'(tb_chain_get("geo4")), "DC_AMBIG of the firmware and the model");
  check_equal(32'(start), 32'(tb_chain_get("azimuth_start")),
              "AZ_START of the firmware and the model");

  job.geo[3] = fraction;
  job.geo[4] = ambiguity;
  job.azimuth_start = start;
  stage_job(job);
  update(slot, ok, reason);
  check(ok && reason == 0, $sformatf("UPDATE of the centroid: ok %0d reason %0d", ok, reason));
endtask

// Centroid 0.03 PRF inside either band edge with ambiguity number 1 or -1,
// from the ports, estimated from the DCE results at the hold after pass A
task test_centroid(int variant);
  int  ambiguity;
  real position;
  test_chain(0, 9, 0, variant, 1);
  ambiguity = int'(signed'(8'(tb_chain_get("geo4"))));
  $display("%s: centroid word 0x%08h, ambiguity %0d, AZ_START %0d", test_name, 32'(tb_chain_get(
           "geo3")), ambiguity, tb_chain_get("azimuth_start"));
  check(ambiguity == (variant == SceneCentroidHigh ? 1 : -1), $sformatf(
        "ambiguity number %0d", ambiguity));
  position = tb_chain_figure("azimuth_position_f64");
  check(finite(position) && magnitude(position - real'(tb_chain_get("target_sample"))) < 0.5,
        $sformatf(
        "float64 target at output sample %.3f, AZ_START puts it at %0d",
        position,
        tb_chain_get(
            "target_sample"
        )
        ));
  position = tb_chain_figure("range_position_f64");
  check(finite(position) && magnitude(position - real'(tb_chain_get("target_cell"))) < 0.5,
        $sformatf(
        "float64 target at range cell %.3f, placed at %0d", position, tb_chain_get("target_cell")));
endtask

// Random scene whose outer bins shift by about 96 cells
task test_shift_saturation();
  test_chain(1, 9, 1, SceneSaturate);
  check(tb_chain_shifts("largest") > 64.0, $sformatf(
        "largest shift %.2f cells, wanted over 64", tb_chain_shifts("largest")));
  check(tb_chain_get("shift_saturated") == 1, "model saturates the shift");
endtask
