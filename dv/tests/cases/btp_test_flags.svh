// =============================================================================
// btp_test_flags.svh : crossing flags raised by one low channel only
// =============================================================================

// The saturation and warm-up flags of a crossing collect every channel of
// every schedule cycle. Only channel 0, written in the first schedule cycle,
// raises them here, while the last channel runs quietly.
task automatic test_flags();
  bit [NUM_CHANNELS-1:0] channels;
  int unsigned           saturated_frames;
  int unsigned           warm_frames;
  btp_xing_data_t        x[3];

  channels = '0;
  channels[0] = 1'b1;
  channels[NUM_CHANNELS-1] = 1'b1;
  setup_channels(channels, adc.baseline, 4, 0);
  mon.keep_frames = 1;
  start_and_warm_up();
  wait_crossings(4);

  // Saturated flat top on channel 0 only
  mon.frames.delete();
  foreach (x[i]) x[i] = flat_xing(adc.baseline);
  for (int k = 1; k < 8; k++) x[k/SAMPLES_PER_CH].sample[0][k%SAMPLES_PER_CH] = ADC_MAX;
  foreach (x[i]) adc.queue_crossing(x[i]);
  wait_crossings(12);
  saturated_frames = 0;
  foreach (mon.frames[i]) begin
    if (mon.frames[i].lane != 0) continue;
    if (mon.frames[i].energy[0] == 8'd255) begin
      expect_true(mon.frames[i].header[7], "SATURATED clear in the frame with 255 on channel 0");
      saturated_frames++;
    end else begin
      expect_true(!mon.frames[i].header[7], "SATURATED set without a saturated energy");
    end
  end
  expect_true(saturated_frames == 1, $sformatf("%0d frames with 255 on channel 0",
                                                saturated_frames));

  // Warm-up of channel 0 alone after an unmask
  set_mask(~(channels & ~NUM_CHANNELS'(1)));
  wait_crossings(3);
  mon.frames.delete();
  set_mask(~channels);
  wait_crossings(WARMUP_XINGS + 8);
  warm_frames = 0;
  foreach (mon.frames[i]) begin
    if (mon.frames[i].lane == 0 && mon.frames[i].header[8]) warm_frames++;
  end
  expect_true(warm_frames >= WARMUP_XINGS - 1 && warm_frames <= WARMUP_XINGS + 1,
              $sformatf("%0d frames with WARMUP after unmasking channel 0", warm_frames));
endtask
