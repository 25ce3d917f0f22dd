// =============================================================================
// btp_test_raw_resync.svh : resync during an event, waiting events dropped
// =============================================================================

task automatic test_raw_resync();
  int unsigned received;
  int unsigned accepted;

  raw_start(RAW_ALL_CHANNELS);
  set_readout(5, NSAMPLES_MAX);
  for (int round = 0; round < 3; round++) begin
    btp_raw_model_pkg::btp_raw_event first;

    // Four events, the first in transmission when the resync comes
    received = evmon.events_received;
    accepted = model.raw.events_accepted;
    for (int i = 0; i < 4; i++) raw_accept();
    first = model.raw.events[accepted];
    while (!first.header_seen) wait_cycles(1);
    wait_crossings(1);
    expect_true(!first.last_seen, "first event finished before the resync");
    cmd.send(CMD_RESYNC, 2 + 3 * round);
    wait_cycles(6);
    expect_read(RAW_EVENT_NUM, 0, "after resync");
    raw_drain();
    expect_true(first.last_seen, "event in transmission not finished");
    expect_true(evmon.events_received == received + 1, $sformatf(
                "%0d events after the resync, expected only the one in transmission",
                evmon.events_received - received
                ));

    // Numbering restarts at 0
    raw_accept();
    wait_crossings(4);
    raw_drain();
    expect_true(evmon.events_received == received + 2, "event after the resync not received");
  end
  expect_true(model.raw.events_dropped == 0, "an accept was counted as an overflow");
endtask
