// Detected power output formats against the model

localparam logic [31:0] OutputFill = 32'hA5C3_5A3C;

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
  model_setup(0, 9, 9, p0);

  // Mean over the looks in binary32, and uint16 scaled so the brighter pixels saturate
  if (format == 1) begin
    scale = tb_chain_float_word(1.0 / (looks_range * looks_azimuth));
  end else begin
    mean_power = tb_chain_mean_power();
    check(mean_power > 0.0, $sformatf("mean SLC power %g from the model", mean_power));
    scale = tb_chain_float_word(0.8 * 65535.0 / (looks_range * looks_azimuth * mean_power));
  end
  tb_chain_format(format, looks_range, looks_azimuth, scale);
  job = model_job(0, 9, 9, p0);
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
