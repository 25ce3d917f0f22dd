// =============================================================================
// btp_test_playback_rst_pulse.svh : one-cycle core reset around playback
// =============================================================================

// Phases of the reset cycle, from T(n)
localparam int unsigned PULSE_RESET_PHASES[5] = '{0, 1, 3, 7, 10};

// rst_n low in exactly cycle `at`
task automatic pulse_reset_at(longint unsigned at);
  if (cycle + 1 > at) tb_error($sformatf("reset for cycle %0d queued at cycle %0d", at, cycle));
  wait_until_cycle(at - 1);
  core_reset(1);
  wait_cycles(1);
endtask

// Played frames of lane 0 with frame_start at or after `from`
function automatic int unsigned pulse_played_since(longint unsigned from);
  return play_count_frames(from, 64'hFFFF_FFFF_FFFF_FFFF, 1);
endfunction

task automatic pulse_reset_round(int unsigned phase, bit running);
  longint unsigned t0;
  longint unsigned reset_cycle;
  longint unsigned mark;
  string what;

  what = $sformatf("one-cycle core reset at T(n) + %0d, playback %s", phase,
                   running ? "running and armed" : "armed");
  mon.frames.delete();
  if (running) begin
    play_config(8, 1);
    apb.write_ok(PLAY_CMD, PLAY_START | PLAY_ARM);
    wait_crossings(2);
    wait_cycles(X_FRAME_BEAT0);
    expect_true(pulse_played_since(0) != 0, $sformatf("%s: no played frame before the reset", what
                ));
    play_expect_status(1, 1, $sformatf("%s, before", what));
  end else begin
    play_config(3, 0);
    apb.write_ok(PLAY_CMD, PLAY_ARM);
    wait_crossings(1);
    play_expect_status(0, 1, $sformatf("%s, before", what));
  end
  compare_kept_energies();

  next_crossing_t0(t0);
  reset_cycle = t0 + phase;
  $display("playback_rst_pulse: %s in cycle %0d", what, reset_cycle);
  pulse_reset_at(reset_cycle);
  mark = cycle;
  mon.frames.delete();
  wait_cycles(2);
  play_expect_status(0, 0, $sformatf("%s, after", what));

  // No run goes on, and a test pulse finds playback disarmed
  wait_crossings(2);
  cmd.send(CMD_TEST_PULSE, 0);
  wait_crossings(4);
  wait_cycles(X_FRAME_BEAT0);
  play_expect_status(0, 0, $sformatf("%s, after a test pulse", what));
  expect_true(pulse_played_since(mark) == 0, $sformatf(
              "%s: %0d played frames after the reset", what, pulse_played_since(mark)));
  wait_crossings(WARMUP_XINGS);
  compare_kept_energies();

  // Playback works again
  mon.frames.delete();
  play_config(2, 0);
  apb.write_ok(PLAY_CMD, PLAY_ARM);
  wait_crossings(1);
  mark = cycle;
  cmd.send(CMD_TEST_PULSE, 0);
  wait_crossings(4);
  wait_cycles(X_FRAME_BEAT0);
  expect_true(pulse_played_since(mark) == 2, $sformatf(
              "%s: test pulse after the reset played %0d crossings, expected 2",
              what,
              pulse_played_since(mark)
              ));
  play_wait_idle(4);
  compare_kept_energies();
endtask

task automatic test_playback_rst_pulse();
  btp_xing_data_t memory[$];
  bit [NUM_CHANNELS-1:0] channels;

  channels = '1;
  channels[2] = 0;
  setup_channels(channels, adc.baseline, 9, 0);
  mon.keep_frames = 1;
  for (int x = 0; x < 8; x++) memory.push_back(play_random_xing());
  play_add_pulse(memory, 1, 2, 1800, 0);
  play_add_pulse(memory, 5, 0, 900, 0);
  foreach (memory[x]) play_load(x, memory[x]);
  raw_feed_start();
  start_and_warm_up();

  foreach (PULSE_RESET_PHASES[i]) begin
    pulse_reset_round(PULSE_RESET_PHASES[i], 1'b0);
    pulse_reset_round(PULSE_RESET_PHASES[i], 1'b1);
  end
endtask
