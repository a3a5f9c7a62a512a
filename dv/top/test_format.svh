// Detected power output formats against the model

localparam logic [31:0] OutputFill = 32'hA5C3_5A3C;

// Every power job is 256 x 256 on the short-pulse scene
localparam int PowerLog2Size = 8;

task test_power(int format, int looks_range, int looks_azimuth);
  tb_job job;
  logic [31:0] p0;
  logic [31:0] scale;
  longint area;
  longint bad;
  real mean_power;
  int slot;
  int rows;
  int pixels;
  int saturated;
  string what;

  if (format == 1) what = $sformatf("%0d x %0d looks, binary32", looks_range, looks_azimuth);
  else what = $sformatf("%0d x %0d looks, uint16", looks_range, looks_azimuth);
  set_watchdog(8_000_000);
  memory_timing_default();
  reset_all(8);
  reg_write("CTRL", put("CTRL.STEP", 1));
  p0 = 32'h0000_2000;
  tb_chain_variant(SceneShortPulse);
  model_setup(0, PowerLog2Size, PowerLog2Size, p0);

  // Mean over the looks in binary32, and uint16 scaled so the brighter pixels saturate
  if (format == 1) begin
    scale = tb_chain_float_word(1.0 / (looks_range * looks_azimuth));
  end else begin
    mean_power = tb_chain_mean_power();
    check(mean_power > 0.0, $sformatf("mean SLC power %g from the model", mean_power));
    scale = tb_chain_float_word(0.8 * 65535.0 / (looks_range * looks_azimuth * mean_power));
  end
  tb_chain_format(format, looks_range, looks_azimuth, scale);
  job = model_job(0, PowerLog2Size, PowerLog2Size, p0);
  job.format = format;
  job.looks_range = looks_range;
  job.looks_azimuth = looks_azimuth;
  job.out_scale = scale;
  rows = job.valid_cells() / looks_range;
  pixels = job.output_samples() / looks_azimuth;
  $display("%s: %s, %0d rows of %0d pixels, stride %0d, scale 0x%08h", test_name, what, rows,
           pixels, job.out_stride, scale);

  // Submission checks of the format fields
  job.format = 0;
  submit_expect(job, 6, slot);
  job.format = format;
  job.out_stride -= 64;
  submit_expect(job, 5, slot);
  job.out_stride += 64;

  // Every SLC-sized row filled, so a write outside the power rows shows
  area = longint'(job.valid_cells()) * job.out_stride;
  tb_chain_fill(job.out_base, area, OutputFill);
  submit_expect(job, 0, slot);
  model_run(slot, job.tag, 6_000_000, what);
  saturated = tb_chain_out_saturated();
  $display("%s: %s, %0d of %0d pixels saturated in the model, record status 0x%08h", test_name,
           what, saturated, rows * pixels, model_record.status);
  if (format == 2)
    check(saturated > 0 && saturated < rows * pixels, $sformatf(
          "%s: %0d of %0d pixels saturate, some but not all wanted", what, saturated, rows * pixels
          ));
  bad = tb_chain_compare_area(job.out_base, area);
  check(bad == 0, $sformatf("%s: %0d words of the output area differ from the model", what, bad));
  check_equal(model_record.nonfinite, 0, {what, ": DONE_NONFINITE"});
endtask

// Power job of the current model setup, with the model switched to it
function tb_job power_job(int format, int looks_range, int looks_azimuth, logic [31:0] scale,
                          int azimuth_start, logic [31:0] p0);
  tb_job job;
  tb_chain_format(format, looks_range, looks_azimuth, scale);
  tb_chain_update(int'(tb_chain_get("geo3")), int'(tb_chain_get("geo4")), azimuth_start);
  job = model_job(0, PowerLog2Size, PowerLog2Size, p0);
  job.format = format;
  job.looks_range = looks_range;
  job.looks_azimuth = looks_azimuth;
  job.out_scale = scale;
  return job;
endfunction

function string power_name(tb_job job);
  return $sformatf("%0d x %0d looks, %s, AZ_START %0d", job.looks_range, job.looks_azimuth,
                   job.format == 1 ? "binary32" : "uint16", job.azimuth_start);
endfunction

// Output area of a finished power job against the model
task power_results(tb_job job);
  string what;
  int rows;
  int pixels;
  int saturated;
  longint bad;
  what = power_name(job);
  rows = job.valid_cells() / job.looks_range;
  pixels = job.output_samples() / job.looks_azimuth;
  saturated = tb_chain_out_saturated();
  $display("%s: %s, %0d rows of %0d pixels, %0d saturated in the model", test_name, what, rows,
           pixels, saturated);
  if (job.format == 2)
    check(saturated > 0 && saturated < rows * pixels, $sformatf(
          "%s: %0d of %0d pixels saturate, some but not all wanted", what, saturated, rows * pixels
          ));
  bad = tb_chain_compare_area(job.out_base, longint'(job.valid_cells()) * job.out_stride);
  check(bad == 0, $sformatf("%s: %0d words of the output area differ from the model", what, bad));
  check_equal(model_record.nonfinite, 0, {what, ": DONE_NONFINITE"});
endtask

// Both power formats on one segment, each with an AZ_START that wraps the
// trim window at a different sample. The two jobs are queued together, so
// the segment is still unreleased for the second, and the model is set up
// again for the second once the first has been compared.
task test_power_wrap(int looks_range, int looks_azimuth);
  tb_job first;
  tb_job second;
  logic [31:0] p0;
  logic [31:0] scale;
  real mean_power;
  int first_slot;
  int second_slot;
  int pulses;
  int slot;

  set_watchdog(10_000_000);
  memory_timing_default();
  reset_all(8);
  reg_write("CTRL", put("CTRL.STEP", 1));
  p0 = 32'h0000_2000;
  pulses = 1 << PowerLog2Size;
  tb_chain_variant(SceneShortPulse);
  model_setup(0, PowerLog2Size, PowerLog2Size, p0);
  mean_power = tb_chain_mean_power();
  check(mean_power > 0.0, $sformatf("mean SLC power %g from the model", mean_power));
  scale = tb_chain_float_word(0.8 * 65535.0 / (looks_range * looks_azimuth * mean_power));

  // The wrap lands inside a pixel and inside a 64-byte block for every look
  // count. The model is left set up for the first job.
  second = power_job(2, looks_range, looks_azimuth, scale, pulses - 37, p0);
  second.tag = second.tag + 1;
  first = power_job(1, looks_range, looks_azimuth,
                    tb_chain_float_word(1.0 / (looks_range * looks_azimuth)), pulses - 101, p0);
  check(first.azimuth_start + first.output_samples() > pulses &&
          second.azimuth_start + second.output_samples() > pulses,
        "AZ_START wraps the trim window of both jobs");

  // AZ_START must stay below N_p, and only the power formats take looks
  second.azimuth_start = pulses;
  submit_expect(second, 10, slot);
  second.azimuth_start = pulses - 37;
  second.format = 3;
  submit_expect(second, 11, slot);
  second.format = 2;

  tb_chain_fill(first.out_base, longint'(first.valid_cells()) * first.out_stride, OutputFill);
  submit_expect(first, 0, first_slot);
  submit_expect(second, 0, second_slot);
  model_run(first_slot, first.tag, 4_000_000, power_name(first));
  power_results(first);

  // The second job is held after pass R at the latest, far from its output pass
  if (tb_chain_setup(
          1,
          0,
          0,
          PowerLog2Size,
          PowerLog2Size,
          PowerLog2Size + 1,
          p0,
          RING0,
          STATUS0,
          WORK + ModelOffset,
          OUTPUT + ModelOffset,
          TABLES + ModelOffset,
          seed
      ) != 0)
    check(0, "model setup of the second job failed");
  void'(power_job(2, looks_range, looks_azimuth, scale, pulses - 37, p0));
  tb_chain_fill(second.out_base, longint'(second.valid_cells()) * second.out_stride, OutputFill);
  model_run(second_slot, second.tag, 4_000_000, power_name(second));
  power_results(second);
endtask
