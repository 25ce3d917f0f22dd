// =============================================================================
// btp_test_raw_resets.svh : core and APB resets during a copy and an event
// =============================================================================

// An APB access is queued at once, so its setup is in the first cycle after
// the reset ends.
task automatic raw_reset_round(bit core, bit during_event);
  btp_raw_model_pkg::btp_raw_event e;
  logic [31:0] data;
  bit error;
  int unsigned accepted;

  accepted = model.raw.events_accepted;
  set_readout(0, NSAMPLES_MAX);
  raw_accept();
  e = model.raw.events[$];
  if (during_event) begin
    while (!e.header_seen) wait_cycles(1);
    wait_cycles(PHASES + 4);
  end else begin
    // The copy waits for crossing a + 1, which is recorded at T(a+1) + BEATS + 1
    wait_cycles(PHASES + BEATS + 3);
  end
  expect_true(!e.last_seen, "event finished before the reset");

  if (core) begin
    core_reset(6);
    apb.read(RAW_EVENT_NUM, data, error);
    expect_true(!error && data == 0, $sformatf("EVENT_NUM %0d after the core reset", data));
    raw_drain();
    expect_true(!e.last_seen, "event finished across the core reset");
    wait_crossings(WARMUP_XINGS + 4);
  end else begin
    apb_reset(6);
    apb.read(RAW_READOUT_CFG, data, error);
    expect_true(!error && data == 32'h800, $sformatf("READOUT_CFG %h after the APB reset", data));
    raw_drain();
    expect_true(e.last_seen, "event lost in the APB reset");
    setup_channels(RAW_ALL_CHANNELS, adc.baseline, 9, 0);
    wait_crossings(2);
  end

  // Events work again
  set_readout(2, 5);
  raw_accept();
  wait_crossings(3);
  raw_drain();
  expect_true(model.raw.events[$].last_seen, "event after the reset not received");
endtask

task automatic test_raw_resets();
  raw_start(RAW_ALL_CHANNELS);
  wait_crossings(8);
  raw_reset_round(1, 0);
  raw_reset_round(1, 1);
  raw_reset_round(0, 0);
  raw_reset_round(0, 1);
  expect_true(model.raw.events_dropped == 0, "an accept was dropped");
endtask
