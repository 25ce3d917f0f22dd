// =============================================================================
// btp_test_small_sat.svh : one saturated sample at every window position
// =============================================================================

task automatic test_small_sat();
  bit [NUM_CHANNELS-1:0] channels;
  int unsigned channel_list[3];

  channel_list = '{0, 7, NUM_CHANNELS - 1};
  channels = '0;
  foreach (channel_list[i]) channels[channel_list[i]] = 1;
  setup_channels(channels, adc.baseline, 6, 1);
  mon.keep_frames = 1;
  start_and_warm_up();

  // A single unit tap at position k puts the saturated sample at window
  // position k of the output that fires. Odd and even sample positions
  // exercise both outputs of a crossing.
  for (int k = 0; k < TAPS; k++) begin
    for (int parity = 0; parity < HALVES; parity++) begin
      int taps[TAPS];
      btp_xing_data_t x;
      int unsigned count[NUM_CHANNELS];
      foreach (taps[i]) taps[i] = (i == k) ? 3 : 0;
      foreach (channel_list[i]) set_taps(0, channel_list[i], taps);
      wait_crossings(4);
      mon.frames.delete();
      x = flat_xing(adc.baseline);
      foreach (channel_list[i]) x.sample[channel_list[i]][2*parity] = ADC_MAX;
      adc.queue_crossing(x);
      wait_crossings(10);
      foreach (count[c]) count[c] = 0;
      foreach (mon.frames[i]) begin
        if (mon.frames[i].lane != 0) continue;
        foreach (channel_list[j]) begin
          if (mon.frames[i].energy[channel_list[j]] == 8'd255) count[channel_list[j]]++;
          else
            expect_true(mon.frames[i].energy[channel_list[j]] == 0, $sformatf(
                        "tap %0d: channel %0d energy %0d",
                        k,
                        channel_list[j],
                        mon.frames[i].energy[channel_list[j]]
                        ));
        end
      end
      foreach (channel_list[j]) begin
        expect_true(count[channel_list[j]] == 1, $sformatf(
                    "tap %0d sample %0d: channel %0d gave %0d saturated energies",
                    k,
                    2 * parity,
                    channel_list[j],
                    count[channel_list[j]]
                    ));
      end
      compare_kept_energies();
    end
  end
endtask
