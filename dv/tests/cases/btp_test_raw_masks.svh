// =============================================================================
// btp_test_raw_masks.svh : masked channels and skipped beats in the history
// =============================================================================

task automatic test_raw_masks();
  bit [NUM_CHANNELS-1:0] enabled;
  int unsigned lookbacks[5] = '{0, 2, 9, 40, 150};

  // A quarter of the channels enabled: beat 0 whole, one channel of the last
  // beat, and the rest spread so that the middle beats are skipped.
  enabled = '0;
  for (int c = 0; c < CH_PER_BEAT; c++) enabled[c] = 1;
  enabled[NUM_CHANNELS-1] = 1;
  for (
      int c = CH_PER_BEAT + 1; c < NUM_CHANNELS && $countones(enabled) < NUM_CHANNELS / 4; c += 5
  ) begin
    if (BEATS > 2 && c / CH_PER_BEAT == 3) continue;
    enabled[c] = 1;
  end
  raw_start(enabled);

  // Accepts reaching before the first crossing recorded: zeros, incomplete
  set_readout(100, NSAMPLES_MAX);
  raw_accept();
  wait_crossings(3);
  set_readout(WARMUP_XINGS + 3, 5);
  raw_accept();
  wait_crossings(LOOKBACK_MAX);

  foreach (lookbacks[i]) begin
    set_readout(lookbacks[i], NSAMPLES_MAX - i);
    raw_accept();
    wait_crossings(raw_event_crossings(NSAMPLES_MAX));
  end

  // Channels of skipped beats unmasked in mid-run, at a beat phase
  for (int c = 0; c < NUM_CHANNELS; c++) if (c / CH_PER_BEAT == LAST_BEAT - 1) enabled[c] = 1;
  if (BEATS > 2) enabled[3*CH_PER_BEAT+2] = 1;
  wait_phase(1);
  set_mask(~enabled);
  foreach (lookbacks[i]) begin
    set_readout(lookbacks[i], NSAMPLES_MIN + i);
    raw_accept();
    wait_crossings(raw_event_crossings(NSAMPLES_MIN + i));
  end

  // And masked again: beats written before stay in the events that reach them
  enabled[NUM_CHANNELS-1] = 0;
  set_mask(~enabled);
  wait_crossings(2);
  set_readout(6, NSAMPLES_MAX);
  raw_accept();
  wait_crossings(raw_event_crossings(NSAMPLES_MAX));

  // All channels masked: every beat skipped
  set_mask('0 - 1);
  wait_crossings(3);
  set_readout(1, NSAMPLES_MAX);
  raw_accept();
  wait_crossings(raw_event_crossings(NSAMPLES_MAX));
  set_readout(30, NSAMPLES_MAX);
  raw_accept();
  raw_drain();
  expect_all_delivered("masks");
  expect_true(model.raw.events_dropped == 0, "an accept was dropped");
endtask
