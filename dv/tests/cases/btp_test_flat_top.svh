// =============================================================================
// btp_test_flat_top.svh : saturated flat tops and the override rule
// =============================================================================

task automatic test_flat_top();
  bit [NUM_CHANNELS-1:0] channels;
  int smooth[TAPS] = '{20, 40, 60, 80, 80, 60, 40, 20};
  int undershoot[TAPS] = '{1, 0, 0, -1, 0, 0, 0, 0};
  int unsigned saturated_count[NUM_CHANNELS];
  int unsigned number_before;

  channels = '0;
  channels[2] = 1;
  channels[NUM_CHANNELS-3] = 1;
  setup_channels(channels, adc.baseline, 4, 0);
  set_taps(0, 2, smooth);
  set_taps(0, NUM_CHANNELS - 3, undershoot);
  mon.keep_frames = 1;
  start_and_warm_up();

  // Flat tops of 6 to 11 samples, one with a dip and a second rise
  for (int p = 0; p < 6; p++) begin
    btp_xing_data_t x[4];
    foreach (x[i]) x[i] = flat_xing(adc.baseline);
    for (int k = 0; k < 6 + p; k++) begin
      int unsigned position;
      position = 1 + k;
      foreach (channels[c]) begin
        if (channels[c]) x[position/SAMPLES_PER_CH].sample[c][position%SAMPLES_PER_CH] = ADC_MAX;
      end
    end
    if (p == 5) begin
      foreach (channels[c]) if (channels[c]) x[1].sample[c][3] = 12'd3000;
    end
    mon.frames.delete();
    foreach (x[i]) adc.queue_crossing(x[i]);
    wait_crossings(14);

    // Exactly one 255 per channel and pulse
    foreach (saturated_count[c]) saturated_count[c] = 0;
    foreach (mon.frames[i]) begin
      if (mon.frames[i].lane != 0) continue;
      foreach (channels[c]) if (mon.frames[i].energy[c] == 8'd255) saturated_count[c]++;
    end
    foreach (channels[c]) begin
      if (channels[c])
        expect_true(saturated_count[c] == 1, $sformatf(
                    "pulse %0d channel %0d gave %0d saturated energies", p, c, saturated_count[c]));
    end
    compare_kept_energies();
  end
endtask
