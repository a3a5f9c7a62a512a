// Ingest scoreboard: ring, slot status words and statistics

tb_ingest_model ingest_model[2];

task ingest_configure(int channel, int log2_nr, int log2_slots, longint ring_base,
                      longint status_base, int gap_limit, int dup_window);
  tb_ingest_model model;
  channel_setup(channel, log2_nr, log2_slots, ring_base, status_base, gap_limit, dup_window);
  model = ingest_model[channel];
  model.log2_nr = log2_nr;
  model.log2_slots = log2_slots;
  model.ring_base = ring_base;
  model.status_base = status_base;
  model.gap_limit = gap_limit;
  model.dup_window = dup_window;
endtask

// Every pulse goes to the digitizer and, in order, through the scoreboard
task stream(int channel, tb_pulse pulse);
  if (channel == 0) digitizer0.send(pulse);
  else digitizer1.send(pulse);
  ingest_model[channel].packet(pulse);
endtask

task ingest_compare(int channel, string what);
  tb_ingest_model model;
  tb_stats_t stats;
  int bad_words;
  int bad_slots;
  model = ingest_model[channel];
  read_stats(channel, stats);

  // Counters
  check(stats.pulses == model.pulses || stats.pulses == model.pulses_with_fills, $sformatf(
        "%s ch%0d PULSES %0d, expected %0d or %0d with fills",
        what,
        channel,
        stats.pulses,
        model.pulses,
        model.pulses_with_fills
        ));
  check(
      (stats.samples == model.samples_stored && stats.sum_i == model.sum_i_stored &&
         stats.sum_q == model.sum_q_stored && stats.power == model.power_stored) ||
        (stats.samples == model.samples_received && stats.sum_i == model.sum_i_received &&
         stats.sum_q == model.sum_q_received && stats.power == model.power_received),
      $sformatf(
      "%s ch%0d SAMPLES/SUM_I/SUM_Q/POWER %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
      what,
      channel,
      stats.samples,
      $signed(
          stats.sum_i
      ),
      $signed(
          stats.sum_q
      ),
      stats.power,
      model.samples_stored,
      model.sum_i_stored,
      model.sum_q_stored,
      model.power_stored
      ));
  check_equal(stats.gap_events, model.gap_events, $sformatf("%s ch%0d GAP_EVENTS", what, channel));
  check_equal(stats.gap_pulses, model.gap_pulses, $sformatf("%s ch%0d GAP_PULSES", what, channel));
  if (model.gap_events != 0)
    check_equal(stats.gap_first, model.gap_first, $sformatf("%s ch%0d GAP_FIRST", what, channel));
  check_equal(stats.duplicates, model.duplicates, $sformatf("%s ch%0d DUPLICATES", what, channel));
  check_equal(stats.resyncs, model.resyncs, $sformatf("%s ch%0d RESYNCS", what, channel));
  check_equal(stats.short_pulses, model.short_pulses, $sformatf("%s ch%0d SHORT", what, channel));
  check_equal(stats.long_pulses, model.long_pulses, $sformatf("%s ch%0d LONG", what, channel));
  check_equal(stats.overflows, model.overflows, $sformatf("%s ch%0d OVERFLOWS", what, channel));
  check_equal(stats.write_errors, model.write_errors, $sformatf(
              "%s ch%0d WRITE_ERRORS", what, channel));
  check_equal(get("CHn_LAST_VALID.VALID", stats.last_valid), model.last_valid, $sformatf(
              "%s ch%0d LAST_VALID", what, channel));
  if (model.last_valid)
    check_equal(stats.last_count, model.last_count, $sformatf("%s ch%0d LAST_COUNT", what, channel
                ));

  // Slot status words and samples
  bad_slots = 0;
  bad_words = 0;
  foreach (model.slot_count[slot]) begin
    longint status_address;
    longint slot_address;
    logic [31:0] count_word;
    logic [31:0] flag_word;
    status_address = model.status_base + 8 * slot;
    slot_address = model.ring_base + longint'(slot) * model.range_cells() * 4;
    count_word = tb_mem_read32(status_address);
    flag_word = tb_mem_read32(status_address + 4);
    if (count_word != model.slot_count[slot] || flag_word != 32'(model.slot_flags[slot])) begin
      bad_slots++;
      if (bad_slots <= 4)
        $display(
            "FAIL %s ch%0d slot %0d status 0x%08h/0x%08h, expected 0x%08h/0x%08h",
            what,
            channel,
            slot,
            count_word,
            flag_word,
            model.slot_count[slot],
            model.slot_flags[slot]
        );
    end
    if (model.slot_flags[slot][3]) continue;
    for (int index = 0; index < model.range_cells(); index++) begin
      logic [31:0] seen;
      seen = tb_mem_read32(slot_address + 4 * index);
      if (seen != model.cell_word(slot, index)) begin
        bad_words++;
        if (bad_words <= 4)
          $display(
              "FAIL %s ch%0d slot %0d index %0d: 0x%08h, expected 0x%08h",
              what,
              channel,
              slot,
              index,
              seen,
              model.cell_word(
                  slot, index
              )
          );
      end
    end
  end
  check(bad_slots == 0, $sformatf("%s ch%0d: %0d slot status words wrong", what, channel, bad_slots
        ));
  check(bad_words == 0, $sformatf("%s ch%0d: %0d ring words wrong", what, channel, bad_words));
endtask
