// RD chain against the reference model

// Acceptance limits
localparam real SqnrMinDb = 110.0;
localparam real PeakToleranceCells = 0.02;
localparam real SidelobeToleranceDb = 0.05;
localparam real PslrMaxDb = -16.0;
localparam real IslrMaxDb = -13.0;
localparam real CyclesPerPixelMax = 2.8;

string pass_names[11] = '{"none", "R", "A", "W", "B", "C", "D", "T", "S1", "S2", "S3"};
int rd_program[6] = '{1, 2, 3, 4, 5, 6};

// Job of the model setup, as firmware stages it
function tb_job chain_job(int channel, int log2_size, logic [31:0] p0);
  tb_job job;
  job = new();
  job.tag = int'(tb_chain_get("tag"));
  job.channel = channel;
  job.replica = tb_chain_get("replica") != 0;
  job.log2_nr = log2_size;
  job.log2_np = log2_size;
  job.chirp_length = int'(tb_chain_get("chirp_length"));
  job.aperture = int'(tb_chain_get("aperture"));
  job.azimuth_start = int'(tb_chain_get("azimuth_start"));
  job.p0 = p0;
  job.work_base = WORK;
  job.out_base = OUTPUT;
  job.out_stride = int'(tb_chain_get("out_stride"));
  job.rtable_base = tb_chain_get("rtable_base");
  job.atable_base = tb_chain_get("atable_base");
  job.dce_base = tb_chain_get("dce_base");
  foreach (job.geo[i]) job.geo[i] = 32'(tb_chain_get($sformatf("geo%0d", i)));
  return job;
endfunction

// NaN and infinity both fail this
function automatic bit finite(real value);
  return value == value && value - value == 0.0;
endfunction

function automatic real magnitude(real value);
  return value < 0.0 ? -value : value;
endfunction

// Figures of the last measure against the acceptance limits
task check_figures(bit point);
  string axes[2] = '{"range", "azimuth"};
  real sqnr;
  real seen;
  real expected;

  sqnr = tb_chain_figure("sqnr");
  check(finite(sqnr) && sqnr >= SqnrMinDb, $sformatf(
        "SQNR %.2f dB against float64, limit %.0f dB", sqnr, SqnrMinDb));
  if (!point) return;

  foreach (axes[i]) begin
    seen = tb_chain_figure({axes[i], "_position"});
    expected = tb_chain_figure({axes[i], "_position_f64"});
    check(finite(seen) && finite(expected) && magnitude(seen - expected) <= PeakToleranceCells,
          $sformatf("%s peak at %.4f, float64 at %.4f", axes[i], seen, expected));

    seen = tb_chain_figure({axes[i], "_pslr"});
    expected = tb_chain_figure({axes[i], "_pslr_f64"});
    check(finite(seen) && finite(expected) && magnitude(seen - expected) <= SidelobeToleranceDb,
          $sformatf("%s PSLR %.3f dB, float64 %.3f dB", axes[i], seen, expected));
    check(finite(seen) && seen <= PslrMaxDb, $sformatf(
          "%s PSLR %.3f dB, limit %.0f dB", axes[i], seen, PslrMaxDb));

    seen = tb_chain_figure({axes[i], "_islr"});
    expected = tb_chain_figure({axes[i], "_islr_f64"});
    check(finite(seen) && finite(expected) && magnitude(seen - expected) <= SidelobeToleranceDb,
          $sformatf("%s ISLR %.3f dB, float64 %.3f dB", axes[i], seen, expected));
    check(finite(seen) && seen <= IslrMaxDb, $sformatf(
          "%s ISLR %.3f dB, limit %.0f dB", axes[i], seen, IslrMaxDb));
  end
endtask

// Segment into the ring, from the ports or preloaded behind a header-only stream
task chain_ingest(int log2_size, logic [31:0] p0, bit preload);
  bit ok;
  int pulses;
  tb_pulse pulse;
  pulses = 1 << log2_size;
  channel_setup(0, log2_size, log2_size + 1, RING0, STATUS0);
  move_release(0, p0);
  channel_enable(0, 1);
  digitizer0.send(make_pulse(0, p0 - 2, 4));

  // Zero-sample packets finish the counts, then the ring is overwritten with the scene.
  // Ingest pads each empty packet to N_r zeros, so the wait grows with the line length.
  if (preload) begin
    for (int row = 0; row < pulses; row++) digitizer0.send(make_pulse(0, p0 + row, 0));
    wait_ingest(0, p0 + pulses - 1, longint'(pulses) * (4 * pulses + 64) + 100_000, ok);
    tb_chain_preload();
    return;
  end
  for (int row = 0; row < pulses; row++) begin
    pulse = make_pulse(0, p0 + row, 1 << log2_size, 2);
    pulse.scene_row = row;
    digitizer0.send(pulse);
  end
endtask

task memory_timing_default();
  mem.latency_min = 100;
  mem.latency_max = 250;
  mem.aw_stall_pct = 10;
  mem.w_stall_pct = 10;
  mem.ar_stall_pct = 10;
  mem.b_gap_pct = 10;
  mem.r_gap_pct = 5;

  // Plain timing, for telling memory behaviour from design faults
  if ($test$plusargs("mem_plain")) begin
    mem.latency_max = 100;
    mem.aw_stall_pct = 0;
    mem.w_stall_pct = 0;
    mem.ar_stall_pct = 0;
    mem.b_gap_pct = 0;
    mem.r_gap_pct = 0;
  end
endtask

// With STEP set, memory is compared with the model at every pass boundary.
// With late_centroid set the job is submitted with a zero centroid, and the
// centroid estimated from the DCE results comes by UPDATE at the hold after
// pass A.
task test_chain(int kind, int log2_size, bit preload, int variant = 0, bit late_centroid = 0);
  tb_job job;
  tb_job submitted;
  tb_record_t record;
  logic [31:0] status;
  logic [31:0] p0;
  int slot;
  int pass;
  int next;
  int reason;
  longint mismatches;
  longint pass_start;
  longint job_start;
  bit ok;
  bit done;

  p0 = kind == 0 ? 32'hFFFF_FF00 : 32'h0000_1000;
  void'($value$plusargs("size=%d", log2_size));
  set_watchdog(64 * (longint'(1) << (2 * log2_size)) + 2_000_000);
  memory_timing_default();
  reset_all(8);
  tb_chain_variant(variant);
  if (tb_chain_setup(
          kind,
          0,
          0,
          log2_size,
          log2_size,
          log2_size + 1,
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
  chain_ingest(log2_size, p0, preload);

  reg_write("CTRL", put("CTRL.STEP", 1));
  submitted = chain_job(0, log2_size, p0);
  if (late_centroid) begin
    submitted.geo[3] = 0;
    submitted.geo[4] = 0;
    submitted.azimuth_start = submitted.aperture / 2;
    tb_chain_update(0, 0, submitted.azimuth_start);
  end
  submit_expect(submitted, 0, slot);
  job_start = cycle;
  pass_start = cycle;
  next = 0;
  done = 0;
  while (!done && cycle - job_start < watchdog_limit) begin
    reg_read("STATUS", status);
    if (get("STATUS.HELD", status) == 1) begin
      pass = get("STATUS.PASS", status);
      check(next < 6 && pass == rd_program[next%6], $sformatf(
            "pass %0d held after %0d passes", pass, next));
      mismatches = tb_chain_pass(pass, 1);
      check(mismatches == 0, $sformatf(
            "pass %s: %0d words differ from the model", pass_names[pass%11], mismatches));
      $display("%s: pass %s held after %0d cycles", test_name, pass_names[pass%11],
               cycle - pass_start);
      if (late_centroid && pass == 2) update_centroid(submitted, slot);
      next++;
      pass_start = cycle;
      command("RESUME");
    end else if (get("STATUS.DONE_COUNT", status) != 0) begin
      done = 1;
    end else begin
      wait_cycles(256);
    end
  end
  check(done, "job did not complete");

  // A job that does not hold after its last pass is compared at its end
  while (next < 6) begin
    mismatches = tb_chain_pass(rd_program[next], 1);
    check(mismatches == 0, $sformatf(
          "pass %s after the job: %0d words differ from the model",
          pass_names[rd_program[next]],
          mismatches
          ));
    next++;
  end
  pop_record(record);
  check_equal(record.tag, job.tag, "record tag");
  check_equal(record.status, put("DONE_STATUS.SHIFT_SAT", 32'(tb_chain_get("shift_saturated"))),
              "record status against the model");
  check_equal(record.slot_bad, tb_chain_slot_bad(), "DONE_SLOT_BAD against the model");
  check(tb_chain_measure(kind == 0) == 0, "image measures");
  check_figures(kind == 0);
endtask
