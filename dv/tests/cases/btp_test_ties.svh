// =============================================================================
// btp_test_ties.svh : peak tie rule on unsaturated plateaus
// =============================================================================

localparam int unsigned TIE_CASES = 10;
localparam int unsigned TIE_LENGTH = 8;
localparam int unsigned TIE_PAD = 2;
localparam int unsigned TIE_XINGS = 2 * TIE_PAD + TIE_LENGTH / 2;

// Kept samples above the pedestal, in time order
function automatic void tie_case(int unsigned index, output int unsigned y[TIE_LENGTH]);
  int unsigned cases[TIE_CASES][TIE_LENGTH] = '{
      '{0, 0, 80, 80, 0, 0, 0, 0},
      '{0, 80, 80, 0, 0, 0, 0, 0},
      '{0, 0, 70, 70, 70, 0, 0, 0},
      '{0, 70, 70, 70, 0, 0, 0, 0},
      '{0, 0, 60, 60, 60, 60, 0, 0},
      '{0, 40, 90, 90, 40, 0, 0, 0},
      '{0, 60, 60, 30, 60, 60, 0, 0},
      '{0, 30, 30, 60, 0, 0, 0, 0},
      '{0, 50, 50, 20, 20, 0, 0, 0},
      '{0, 0, 45, 45, 45, 45, 45, 0}
  };
  y = cases[index];
endfunction

task automatic test_ties();
  int unsigned channel_list[3];
  bit [NUM_CHANNELS-1:0] channels;
  int unsigned fired_total;

  channel_list = '{0, CH_PER_BEAT + 3, NUM_CHANNELS - 1};
  channels = '0;
  foreach (channel_list[i]) channels[channel_list[i]] = 1;
  // Unit tap 0, scale 0 and linear LUTs, so each energy is its fired sample
  setup_channels(channels, adc.baseline, 0, 1);
  mon.keep_frames = 1;
  start_and_warm_up();
  fired_total = 0;

  for (int index = 0; index < TIE_CASES; index++) begin
    for (int phase_sel = 0; phase_sel < 2; phase_sel++) begin
      int unsigned y[TIE_LENGTH];
      int unsigned stream[2*TIE_XINGS];
      int unsigned expected[TIE_XINGS];
      btp_xing_data_t x[TIE_XINGS];
      longint unsigned t0;

      foreach (channel_list[i]) set_channel(channel_list[i], adc.baseline, phase_sel, 0, 0);
      wait_crossings(3);

      // Kept samples of the padded run, then the outputs that fire by the rule
      tie_case(index, y);
      foreach (stream[m]) stream[m] = 0;
      foreach (y[i]) stream[2*TIE_PAD+i] = y[i];
      foreach (expected[n]) expected[n] = 0;
      for (int m = 1; m + 1 < 2 * TIE_XINGS; m++) begin
        if (stream[m] > stream[m-1] && stream[m] >= stream[m+1]) begin
          // Output m belongs to the energy of crossing ceil(m / 2)
          expected[(m+1)/2] = stream[m];
          fired_total++;
        end
      end

      // Kept samples placed in samples 0 and 2, or 1 and 3
      foreach (x[n]) begin
        x[n] = flat_xing(adc.baseline);
        foreach (channel_list[i]) begin
          x[n].sample[channel_list[i]][phase_sel]   = ADC_W'(adc.baseline + stream[2*n]);
          x[n].sample[channel_list[i]][2+phase_sel] = ADC_W'(adc.baseline + stream[2*n+1]);
        end
      end
      mon.frames.delete();
      @(adc.xing_start);
      foreach (x[n]) adc.queue_crossing(x[n]);
      @(adc.xing_start);
      t0 = adc.last_t0;
      wait_crossings(TIE_XINGS + 6);

      for (int n = 0; n < TIE_XINGS; n++) begin
        btp_frame_t f;
        if (!frame_of(t0 + longint'(n * PHASES), 0, f)) begin
          expect_true(0, $sformatf("case %0d: no frame of crossing %0d of the run", index, n));
          continue;
        end
        foreach (channel_list[i]) begin
          expect_true(f.energy[channel_list[i]] == expected[n], $sformatf(
                      "case %0d phase select %0d crossing %0d: channel %0d energy %0d, expected %0d",
                      index,
                      phase_sel,
                      n,
                      channel_list[i],
                      f.energy[channel_list[i]],
                      expected[n]
                      ));
        end
      end
      compare_kept_energies();
    end
  end
  expect_true(fired_total >= 2 * TIE_CASES, $sformatf("only %0d outputs fire", fired_total));
endtask
