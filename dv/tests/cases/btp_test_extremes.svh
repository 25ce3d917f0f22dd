// =============================================================================
// btp_test_extremes.svh : full-scale samples and taps, LUT ends, spy saturation
// =============================================================================

localparam logic [7:0] EXT_ENTRY0 = 8'h77;
localparam logic [7:0] EXT_ENTRY_TOP = 8'hE1;
localparam int unsigned EXT_PULSES = 4;

// Entries 1 to 1022 stay within 1 to 200, so the two ends are recognised
function automatic logic [7:0] ext_entry(int unsigned a);
  if (a == 0) return EXT_ENTRY0;
  if (a == LUT_MAX_ADDR) return EXT_ENTRY_TOP;
  return 8'(1 + (a * 37) % 200);
endfunction

task automatic test_extremes();
  localparam int unsigned CH_NEG = 1;  // pedestal 4095, taps -512, SCALE 15
  localparam int unsigned CH_TOP = CH_PER_BEAT;  // taps 511, SCALE 0, address saturates
  localparam int unsigned CH_LOW = NUM_CHANNELS - 2;  // taps -512, outputs far below zero
  localparam int unsigned CH_SMALL = NUM_CHANNELS - 1;  // small negative outputs, SCALE 2
  localparam int unsigned CH_MIXED = 5;  // alternating full-scale taps, SCALE 8
  int all_low[TAPS] = '{-512, -512, -512, -512, -512, -512, -512, -512};
  int all_high[TAPS] = '{511, 511, 511, 511, 511, 511, 511, 511};
  int mixed[TAPS] = '{511, -512, 511, -512, 511, -512, 511, -512};
  int unit[TAPS] = '{1, 0, 0, 0, 0, 0, 0, 0};
  int unsigned list[5];
  bit [NUM_CHANNELS-1:0] channels;
  int unsigned fired[NUM_CHANNELS];
  logic [7:0] first_energy[NUM_CHANNELS];
  logic [31:0] data;
  int unsigned position;
  bit seen_top;
  bit seen_bottom;
  bit seen_small;

  list = '{CH_NEG, CH_TOP, CH_LOW, CH_SMALL, CH_MIXED};
  channels = '0;
  foreach (list[i]) begin
    channels[list[i]] = 1;
    for (int a = 0; a < int'(LUT_DEPTH); a++) queue_lut(list[i], a, ext_entry(a));
  end
  flush_lut();
  set_channel(CH_NEG, ADC_MAX, 0, 0, 15);
  set_taps(0, CH_NEG, all_low);
  set_channel(CH_TOP, 0, 0, 0, 0);
  set_taps(0, CH_TOP, all_high);
  set_channel(CH_LOW, 0, 1, 0, 0);
  set_taps(0, CH_LOW, all_low);
  set_channel(CH_SMALL, adc.baseline + 10, 0, 0, 2);
  set_taps(0, CH_SMALL, unit);
  set_channel(CH_MIXED, 2000, 0, 3, 8);
  set_taps(0, CH_MIXED, mixed);
  set_mask(~channels);
  mon.keep_frames = 1;
  start_and_warm_up();
  mon.frames.delete();

  // Pulses: four crossings of zeros fill the whole window of the channel
  // below its pedestal, the full-scale channels rise to 4094 without
  // reaching 4095, and the small channel rises by 3 counts
  for (int p = 0; p < EXT_PULSES; p++) begin
    btp_xing_data_t x[5];
    foreach (x[n]) begin
      x[n] = flat_xing(adc.baseline);
      for (int s = 0; s < SAMPLES_PER_CH; s++) begin
        x[n].sample[CH_MIXED][s] = ADC_W'($urandom_range(ADC_MAX - 1));
        if (n < 4) x[n].sample[CH_NEG][s] = '0;
      end
    end
    for (int s = 0; s < SAMPLES_PER_CH; s++) begin
      x[1].sample[CH_TOP][s] = 12'd4094;
      x[1].sample[CH_LOW][s] = 12'd4094;
    end
    x[2].sample[CH_SMALL][0] = ADC_W'(adc.baseline + 13);
    foreach (x[n]) adc.queue_crossing(x[n]);
    wait_crossings(12);
  end
  wait_crossings(4);

  // One fire per pulse on the full-scale channels, at the LUT ends where due
  foreach (fired[c]) begin
    fired[c] = 0;
    first_energy[c] = 0;
  end
  foreach (mon.frames[i]) begin
    if (mon.frames[i].lane != 0) continue;
    foreach (list[j]) begin
      if (mon.frames[i].energy[list[j]] == 0) continue;
      if (fired[list[j]] == 0) first_energy[list[j]] = mon.frames[i].energy[list[j]];
      fired[list[j]]++;
    end
  end
  expect_true(fired[CH_NEG] == EXT_PULSES && first_energy[CH_NEG] == ext_entry(511), $sformatf(
              "pulses below the pedestal: %0d energies, first %0d, expected %0d of %0d",
              fired[CH_NEG],
              first_energy[CH_NEG],
              EXT_PULSES,
              ext_entry(
                  511
              )
              ));
  expect_true(fired[CH_TOP] == EXT_PULSES && first_energy[CH_TOP] == EXT_ENTRY_TOP, $sformatf(
              "full-scale pulses: %0d energies, first %0d, expected %0d of %0d",
              fired[CH_TOP],
              first_energy[CH_TOP],
              EXT_PULSES,
              EXT_ENTRY_TOP
              ));
  expect_true(fired[CH_LOW] == 0, $sformatf("%0d energies from outputs below zero", fired[CH_LOW]));
  expect_true(fired[CH_SMALL] == 0, $sformatf("%0d energies from LUT address 0", fired[CH_SMALL]));
  compare_kept_energies();

  // Spy history: saturated and shifted values of the last crossings
  apb.write_ok(RAW_FREEZE_CMD, FREEZE_TRIGGER_SPY);
  wait_status_bit(RAW_ST_SPY_FROZEN, 1, 8, "spy freeze");
  apb.read_ok(RAW_SPY_POS, data);
  position = data[6:0];
  seen_top = 0;
  seen_bottom = 0;
  seen_small = 0;
  for (int d = 0; d < 4 * 12 + 4; d++) begin
    int unsigned p;
    p = (position + SPY_XINGS - d) % SPY_XINGS;
    foreach (list[j]) begin
      logic [31:0] outputs;
      apb.read_ok(RAW_SPY_MEM + 20'(8 * (64 * p + list[j])), outputs);
      apb.read_ok(RAW_SPY_MEM + 20'(8 * (64 * p + list[j]) + 4), data);
      if (list[j] == CH_TOP && outputs == 32'h7FFF_7FFF) seen_top = 1;
      if (list[j] == CH_LOW && outputs == 32'h8000_8000) seen_bottom = 1;
      if (list[j] == CH_SMALL) begin
        expect_true(
            outputs == 32'hFFFD_FFFD || outputs == 32'hFFFD_0000 || outputs == 32'h0000_FFFD,
            $sformatf("spy outputs %h of the small channel at position %0d", outputs, p));
        if (outputs == 32'hFFFD_FFFD) seen_small = 1;
      end
    end
  end
  expect_true(seen_top, "no spy word saturated at 32767");
  expect_true(seen_bottom, "no spy word saturated at -32768");
  expect_true(seen_small, "no spy word with -10 shifted right by 2");
  freeze_command(FREEZE_UNFREEZE_SPY);
  wait_crossings(4);
endtask
