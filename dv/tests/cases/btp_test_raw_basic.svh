// =============================================================================
// btp_test_raw_basic.svh : accepts at several look-backs and sample counts
// =============================================================================

task automatic test_raw_basic();
  int unsigned lookbacks[6] = '{0, 1, 4, 37, 120, 200};
  int unsigned count;
  int unsigned spacing;

  raw_start(RAW_ALL_CHANNELS);

  // Look-back reaching before the first crossing recorded
  set_readout(150, 6);
  raw_accept();
  wait_crossings(2);

  // History filled. Accepts are spaced so that the derandomizer never fills.
  spacing = raw_event_crossings(NSAMPLES_MAX);
  wait_crossings(LOOKBACK_MAX + 4);
  count = 1;
  foreach (lookbacks[i]) begin
    for (int n = NSAMPLES_MIN; n <= NSAMPLES_MAX; n += 3) begin
      set_readout(lookbacks[i], n);
      raw_accept();
      wait_crossings(spacing + (i + n) % 4);
      count++;
    end
  end
  set_readout(LOOKBACK_MAX, NSAMPLES_MAX);
  raw_accept();
  count++;
  raw_drain();

  expect_true(model.raw.events_dropped == 0, "an accept was dropped");
  expect_true(evmon.events_received == count, $sformatf(
              "%0d events received, %0d accepted", evmon.events_received, count));
  expect_read(RAW_EVENT_NUM, count);
  expect_read(RAW_OVERFLOW_COUNT, 0);
endtask
