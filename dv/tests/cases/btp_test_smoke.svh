// =============================================================================
// btp_test_smoke.svh : a few channels, linear LUTs and pulses
// =============================================================================

task automatic test_smoke();
  bit [NUM_CHANNELS-1:0] channels;
  int unsigned height[NUM_CHANNELS];
  int unsigned fired[NUM_CHANNELS];

  channels = '0;
  channels[0] = 1;
  channels[1] = 1;
  channels[9] = 1;
  channels[NUM_CHANNELS-1] = 1;
  setup_channels(channels, adc.baseline, 9, 0);
  mon.keep_frames = 1;
  start_and_warm_up();

  // Pulses
  foreach (height[c]) height[c] = channels[c] ? 600 + 150 * (c % 4) : 0;
  for (int p = 0; p < 6; p++) begin
    queue_pulse_train(height, p % SAMPLES_PER_CH, 4);
    wait_crossings(8);
  end
  wait_crossings(6);

  // Every pulsed channel fired in some frame
  foreach (fired[c]) fired[c] = 0;
  foreach (mon.frames[i]) begin
    for (int c = 0; c < NUM_CHANNELS; c++) if (mon.frames[i].energy[c] != 0) fired[c]++;
  end
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (channels[c]) expect_true(fired[c] > 0, $sformatf("channel %0d never fired", c));
    else expect_true(fired[c] == 0, $sformatf("masked channel %0d fired", c));
  end
  compare_kept_energies();
  expect_true(model.frames_checked > 0, "no frame compared");
endtask
