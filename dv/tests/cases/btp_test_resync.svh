// =============================================================================
// btp_test_resync.svh : resync aligned and after strobe drift
// =============================================================================

// Strobe shift that makes the re-lock fall in old-timing phase `phase`
function automatic int relock_shift(int unsigned phase);
  return (phase <= PHASES / 2) ? int'(phase) : int'(phase) - int'(PHASES);
endfunction

task automatic test_resync();
  bit [NUM_CHANNELS-1:0] channels;
  int unsigned height[NUM_CHANNELS];
  int unsigned frame_phase;
  int shifts[6];
  logic [31:0] data;

  // The last two shifts put an old-timing frame start at t + 3, which is sent
  // whole, and at t + 4, which is dropped.
  frame_phase = X_FRAME_BEAT0 % PHASES;
  shifts = '{
      1,
      -1,
      5,
      -5,
      relock_shift((frame_phase + PHASES - FRAMER_LEAD) % PHASES),
      relock_shift((frame_phase + PHASES - FRAMER_LEAD - 1) % PHASES)
  };

  channels = '0;
  channels[5] = 1;
  channels[NUM_CHANNELS-4] = 1;
  setup_channels(channels, adc.baseline, 9, 0);
  mon.keep_frames = 1;
  start_and_warm_up();
  foreach (height[c]) height[c] = channels[c] ? 1000 : 0;

  // Aligned resync changes nothing
  mon.frames.delete();
  cmd.send(CMD_RESYNC, 0);
  wait_crossings(4);
  apb.read_ok(REG_STATUS, data);
  expect_true(data[1:0] == 2'b01, $sformatf("STATUS %h after an aligned resync", data));
  begin
    bit have_previous;
    longint unsigned previous;
    have_previous = 0;
    foreach (mon.frames[i]) begin
      if (mon.frames[i].lane != 0) continue;
      if (have_previous)
        expect_true(mon.frames[i].cycle == previous + PHASES, "frame gap after an aligned resync");
      previous = mon.frames[i].cycle;
      have_previous = 1;
    end
  end

  // Drifted strobes, resync at the drifted phase
  foreach (shifts[i]) begin
    queue_pulse_train(height, 0, 4);
    wait_crossings(6);
    adc.shift_next(shifts[i]);
    cmd.send(CMD_RESYNC, (2 + 2 * i) % PHASES);
    mon.frames.delete();
    wait_crossings(WARMUP_XINGS + 4);
    queue_pulse_train(height, 1, 4);
    wait_crossings(8);

    // Frames resume 11 cycles apart, warm-up covers the re-lock
    begin
      bit have_previous;
      longint unsigned previous;
      int unsigned gaps;
      have_previous = 0;
      gaps = 0;
      foreach (mon.frames[i]) begin
        if (mon.frames[i].lane != 0) continue;
        if (have_previous && mon.frames[i].cycle != previous + PHASES) gaps++;
        previous = mon.frames[i].cycle;
        have_previous = 1;
      end
      expect_true(gaps <= 1, $sformatf("shift %0d: %0d gaps in the frames", shifts[i], gaps));
    end
    apb.read_ok(REG_STATUS, data);
    expect_true(data[1:0] == 2'b01, $sformatf("STATUS %h after re-lock", data));
    compare_kept_energies();
  end
  expect_true(mon.latency_min == LATENCY_CYCLES && mon.latency_max == LATENCY_CYCLES, $sformatf(
              "latency %0d to %0d", mon.latency_min, mon.latency_max));
endtask
