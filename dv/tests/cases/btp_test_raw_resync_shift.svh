// =============================================================================
// btp_test_raw_resync_shift.svh : resync with shifted strobes during an event
// =============================================================================

task automatic test_raw_resync_shift();
  int shifts[5] = '{0, 1, -1, 5, -5};
  logic [31:0] data;

  raw_start(RAW_ALL_CHANNELS);
  mon.keep_frames = 1;
  set_readout(5, NSAMPLES_MAX);
  foreach (shifts[i]) begin
    btp_raw_model_pkg::btp_raw_event e;
    longint unsigned cut_before;
    longint unsigned received;
    longint unsigned mark;
    longint unsigned previous;
    int unsigned gaps;
    int unsigned after_gap;
    int unsigned warm_frames;
    bit have_previous;

    // One event, and a second that waits behind it
    received = evmon.events_received;
    raw_accept();
    e = model.raw.events[$];
    raw_accept();
    while (!e.header_seen) wait_cycles(1);
    wait_crossings(1);
    expect_true(!e.last_seen, $sformatf("shift %0d: event finished before the resync", shifts[i]));

    // Resync, then the strobe moves by the shift
    cut_before = mon.frames_cut;
    mon.frames.delete();
    mark = cycle;
    adc.shift_next(shifts[i]);
    cmd.send(CMD_RESYNC, 3 + i);
    wait_crossings(WARMUP_XINGS + 6);
    raw_drain();

    // The event in transmission arrives whole, the waiting one is dropped
    expect_true(e.last_seen, $sformatf("shift %0d: event in transmission lost", shifts[i]));
    expect_true(evmon.events_received == received + 1, $sformatf(
                "shift %0d: %0d events received, expected 1",
                shifts[i],
                evmon.events_received - received
                ));
    expect_true(mon.frames_cut == cut_before, $sformatf(
                "shift %0d: %0d frames cut", shifts[i], mon.frames_cut - cut_before));

    // Frames 11 cycles apart with at most one gap, then warm-up on every lane-0 frame
    have_previous = 0;
    gaps = 0;
    after_gap = 0;
    warm_frames = 0;
    foreach (mon.frames[j]) begin
      btp_frame_t f;
      bit zero;
      f = mon.frames[j];
      if (f.lane != 0) continue;
      if (have_previous && f.cycle != previous + PHASES) begin
        gaps++;
        expect_true(f.cycle > previous + PHASES, $sformatf(
                    "shift %0d: frames at %0d and %0d overlap", shifts[i], previous, f.cycle));
      end
      previous = f.cycle;
      have_previous = 1;
      if (gaps == 0 || after_gap >= WARMUP_XINGS) continue;
      after_gap++;
      zero = 1;
      for (int c = 0; c < NUM_CHANNELS; c++) if (f.energy[c] != 0) zero = 0;
      if (zero && f.header[HEADER_WARMUP_BIT]) warm_frames++;
    end
    if (shifts[i] == 0) begin
      expect_true(gaps == 0, $sformatf("aligned resync: %0d gaps in the frames", gaps));
    end else begin
      expect_true(gaps == 1, $sformatf("shift %0d: %0d gaps in the frames", shifts[i], gaps));
      expect_true(warm_frames == WARMUP_XINGS, $sformatf(
                  "shift %0d: %0d warm-up frames after the re-lock, expected %0d",
                  shifts[i],
                  warm_frames,
                  WARMUP_XINGS
                  ));
    end
    apb.read_ok(REG_STATUS, data);
    expect_true(data[1:0] == 2'b01, $sformatf("shift %0d: STATUS %h", shifts[i], data));

    // Events work on the new timing
    raw_accept();
    wait_crossings(3);
    raw_drain();
    expect_true(model.raw.events[$].last_seen, $sformatf(
                "shift %0d: event after the resync not received", shifts[i]));
  end
  expect_true(model.raw.events_dropped == 0, "an accept was counted as an overflow");
  expect_true(mon.latency_min == LATENCY_CYCLES && mon.latency_max == LATENCY_CYCLES, $sformatf(
              "latency %0d to %0d", mon.latency_min, mon.latency_max));
endtask
