// =============================================================================
// btp_test_adjacent.svh : pulses in adjacent crossings of one channel
// =============================================================================

task automatic test_adjacent();
  bit [NUM_CHANNELS-1:0] channels;
  int identity[TAPS] = '{1, 0, 0, 0, 0, 0, 0, 0};
  int unsigned heights[6] = '{150, 240, 90, 300, 120, 200};
  int unsigned channel;

  channel = NUM_CHANNELS / 2 + 3;
  channels = '0;
  channels[channel] = 1;
  setup_channels(channels, adc.baseline, 0, 1);
  set_taps(0, channel, identity);
  mon.keep_frames = 1;
  start_and_warm_up();
  mon.frames.delete();

  // With one unit tap the output is the sample itself, so each spike at
  // sample 0 fires in its own crossing with energy min(height, 255).
  foreach (heights[i]) begin
    btp_xing_data_t x;
    x = flat_xing(adc.baseline);
    x.sample[channel][0] = ADC_W'(adc.baseline + heights[i]);
    adc.queue_crossing(x);
  end
  wait_crossings(12);

  begin
    int unsigned found;
    int unsigned first;
    found = 0;
    foreach (mon.frames[i]) begin
      if (mon.frames[i].lane != 0 || mon.frames[i].energy[channel] == 0) continue;
      if (found == 0) first = mon.frames[i].header[31:20];
      if (found < 6) begin
        int unsigned expected;
        expected = heights[found] > 255 ? 255 : heights[found];
        expect_true(mon.frames[i].header[31:20] == XING_W'(first + found),
                    "energies not in adjacent crossings");
        expect_true(
            mon.frames[i].energy[channel] == expected, $sformatf(
            "spike %0d gave %0d, expected %0d", found, mon.frames[i].energy[channel], expected));
      end
      found++;
    end
    expect_true(found == 6, $sformatf("%0d non-zero energies for 6 spikes", found));
  end
  compare_kept_energies();
endtask
