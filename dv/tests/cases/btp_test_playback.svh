// =============================================================================
// btp_test_playback.svh : playback runs, start and stop timing, test memory
// =============================================================================

// T(n) of the next crossing, read early in the current one
task automatic play_next_t0(output longint unsigned t0);
  wait_crossings(1);
  wait_phase(1);
  t0 = adc.last_t0 + PHASES;
endtask

// A run started by START with access cycle T(next) + delta, checked by its frames
task automatic play_start_case(int delta, int unsigned crossings, int access_delta);
  longint unsigned t_next;
  longint unsigned t_start;
  longint unsigned t_end;
  longint unsigned first;
  longint unsigned last;
  longint unsigned mark;
  logic [31:0] data;
  bit error;

  play_config(crossings, 0);
  play_next_t0(t_next);
  mark = cycle;
  play_command_at(t_next + longint'(delta), PLAY_START);
  t_start = (delta <= -int'(PLAY_CMD_LEAD)) ? t_next : t_next + PHASES;
  t_end = t_start + PHASES * crossings;

  // Test-memory read around the end of the run: refused while the status is
  // set, up to and including T(e), and served from T(e) + 1
  apb_at(t_end + longint'(access_delta), 1'b0, play_word_addr(1, 0, 3), 32'h0, data, error);
  expect_true(error == (access_delta <= 0), $sformatf(
              "test-memory read with first access T(e) + %0d: pslverr %b", access_delta, error));
  if (!error)
    expect_true(data === play_image[1][0][3*32+:32], $sformatf(
                "test-memory read after the run gave %h", data));
  wait_crossings(2);
  wait_cycles(X_FRAME_BEAT0 + PHASES);

  expect_true(play_span(mark, first, last), $sformatf("START at T(s) + %0d: nothing played", delta));
  expect_true(first == t_start && last == t_end - PHASES, $sformatf(
              "START at T(s) + %0d, %0d crossings: played T %0d to %0d, expected %0d to %0d",
              delta,
              crossings,
              first,
              last,
              t_start,
              t_end - PHASES
              ));
  expect_true(play_count_frames(mark, cycle, 1) == crossings, $sformatf(
              "START at T(s) + %0d: %0d frames played, expected %0d",
              delta,
              play_count_frames(mark, cycle, 1),
              crossings
              ));
endtask

// A loop run stopped by STOP with access cycle T(next) + delta
task automatic play_stop_case(int delta, int unsigned crossings, int unsigned run_for);
  longint unsigned t_next;
  longint unsigned t_end;
  longint unsigned first;
  longint unsigned last;
  longint unsigned mark;

  play_config(crossings, 1);
  mark = cycle;
  apb.write_ok(PLAY_CMD, PLAY_START);
  wait_crossings(run_for);
  play_next_t0(t_next);
  play_command_at(t_next + longint'(delta), PLAY_STOP);
  t_end = (delta <= -int'(PLAY_CMD_LEAD)) ? t_next : t_next + PHASES;
  play_wait_idle(4);
  wait_cycles(X_FRAME_BEAT0 + 2 * PHASES);
  expect_true(play_span(mark, first, last), $sformatf("STOP at T(e) + %0d: nothing played", delta));
  expect_true(last == t_end - PHASES, $sformatf(
              "STOP at T(e) + %0d: last played crossing at T %0d, expected %0d",
              delta,
              last,
              t_end - PHASES
              ));
  expect_true(play_count_frames(mark, cycle, 1) == (last - first) / PHASES + 1,
              "played crossings of a loop run not consecutive");
endtask

// ARM at T(t) + delta with a test pulse in crossing t
task automatic play_arm_case(int delta, bit expect_run);
  longint unsigned t_next;
  longint unsigned mark;
  longint unsigned first;
  longint unsigned last;

  play_config(1, 0);
  play_next_t0(t_next);
  mark = cycle;
  fork
    cmd.send(CMD_TEST_PULSE, 0);
    play_command_at(t_next + longint'(delta), PLAY_ARM);
  join
  wait_cycles(X_FRAME_BEAT0 + 3 * PHASES);
  if (expect_run) begin
    expect_true(play_span(mark, first, last) && first == t_next + PHASES && last == first,
                $sformatf("ARM at T(t) + %0d: played T %0d to %0d, expected %0d once", delta,
                          first, last, t_next + PHASES));
    play_expect_status(0, 0, "after a pulse run");
  end else begin
    expect_true(play_count_frames(mark, cycle, 1) == 0, $sformatf(
                "ARM at T(t) + %0d: the pulse started a run", delta));
    play_expect_status(0, 1, "after a pulse that came before the ARM write");
  end
endtask

// Energies of a played run against the same crossings sent by the ADC. Crossings
// before `from` are left out, because the filter window and the peak decision
// still hold the different crossings before the sequence.
task automatic play_compare_live(btp_xing_data_t memory[$], int unsigned count,
                                 int unsigned from);
  longint unsigned mark;
  longint unsigned first;
  longint unsigned last;
  longint unsigned target;
  longint unsigned live_t0;
  int unsigned compared;
  int unsigned nonzero;

  play_config(count, 0);
  mark = cycle;
  apb.write_ok(PLAY_CMD, PLAY_START);
  wait_crossings(count + 2);
  wait_cycles(X_FRAME_BEAT0 + PHASES);
  if (!play_span(mark, first, last)) begin
    expect_true(0, "run for the comparison with the ADC played nothing");
    return;
  end

  @(adc.xing_start);
  target = adc.crossings_sent + adc.xing_queue.size() + 1;
  for (int i = 0; i < count; i++) adc.queue_crossing(memory[i]);
  while (adc.crossings_sent < target) @(adc.xing_start);
  live_t0 = adc.last_t0;
  wait_crossings(count + 1);
  wait_cycles(X_FRAME_BEAT0 + PHASES);

  compared = 0;
  nonzero  = 0;
  for (int i = from; i < count; i++) begin
    btp_frame_t played;
    btp_frame_t live;
    bit have_played;
    bit have_live;
    have_played = 0;
    have_live   = 0;
    foreach (mon.frames[j]) begin
      if (mon.frames[j].lane != 0) continue;
      if (mon.frames[j].cycle == first + PHASES * i + X_FRAME_BEAT0) begin
        played = mon.frames[j];
        have_played = 1;
      end
      if (mon.frames[j].cycle == live_t0 + PHASES * i + X_FRAME_BEAT0) begin
        live = mon.frames[j];
        have_live = 1;
      end
    end
    if (!have_played || !have_live) begin
      expect_true(0, $sformatf("crossing %0d of the sequence: played or live frame missing", i));
      continue;
    end
    expect_true(played.header[PLAY_HEADER_BIT] && !live.header[PLAY_HEADER_BIT], $sformatf(
                "crossing %0d of the sequence: PLAYBACK flags %b (played) and %b (live)",
                i,
                played.header[PLAY_HEADER_BIT],
                live.header[PLAY_HEADER_BIT]
                ));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      compared++;
      if (live.energy[c] != 0) nonzero++;
      expect_true(played.energy[c] === live.energy[c], $sformatf(
                  "crossing %0d of the sequence, channel %0d: played energy %0d, live %0d",
                  i,
                  c,
                  played.energy[c],
                  live.energy[c]
                  ));
    end
  end
  expect_true(nonzero != 0, "no non-zero energy in the played and live comparison");
  $display("PLAYBACK compared %0d energies with the live crossings, %0d non-zero", compared,
           nonzero);
endtask

task automatic test_playback();
  bit [NUM_CHANNELS-1:0] channels;
  btp_xing_data_t memory[$];
  logic [31:0] data;
  bit error;
  longint unsigned mark;
  longint unsigned first;
  longint unsigned last;

  channels = '1;
  channels[2] = 0;
  channels[9] = 0;
  channels[NUM_CHANNELS-3] = 0;
  setup_channels(channels, adc.baseline, 9, 0);
  mon.keep_frames = 1;

  // Test memory: random beats, a saturated flat top, pulses in adjacent crossings
  for (int x = 0; x < TEST_XINGS; x++) memory.push_back(play_random_xing());
  for (int x = 8; x < 14; x++) memory[x] = flat_xing(adc.baseline);
  play_add_pulse(memory, 9, 1, 3000, 1);
  for (int x = 16; x < 22; x++) memory[x] = flat_xing(adc.baseline);
  play_add_pulse(memory, 17, 0, 900, 0);
  play_add_pulse(memory, 18, 2, 700, 0);
  foreach (memory[x]) play_load(x, memory[x]);
  play_read_back(0, TEST_XINGS);

  // Unmapped words and beats
  for (int w = PLAY_MEM_WORDS; w < 16; w++) begin
    expect_slverr(play_word_addr(0, 0, w), 0);
    expect_slverr(play_word_addr(TEST_XINGS - 1, BEATS - 1, w), 1, 32'h1234_5678);
  end
  for (int k = BEATS; k < 8; k++) begin
    expect_slverr(play_word_addr(3, k, 0), 0);
    expect_slverr(play_word_addr(3, k, 5), 1, 32'h1);
  end
  expect_slverr(PLAY_MEM + 20'h08000, 0);
  expect_slverr(20'h9FFFC, 1, 32'h1);
  expect_read(PLAY_CMD, 0);
  play_config(TEST_XINGS, 1);
  expect_read(PLAY_CFG, 32'h0000_011F);
  apb.write_ok(PLAY_CFG, 32'hFFFF_FEE0);
  expect_read(PLAY_CFG, 32'h0000_0000, "reserved PLAYBACK_CFG bits");
  play_expect_status(0, 0, "before any run");

  // Random ADC beats, so that a crossing taken from the ADC shows
  raw_feed_start();
  start_and_warm_up();
  set_readout(2, NSAMPLES_MAX);

  // Runs started by a test pulse, ARM after and at the pulse cycle
  play_arm_case(1, 0);
  mark = cycle;
  cmd.send(CMD_TEST_PULSE, 0);
  wait_cycles(X_FRAME_BEAT0 + 3 * PHASES);
  expect_true(play_count_frames(mark, cycle, 1) == 1, "armed pulse started no run of one crossing");
  play_arm_case(0, 1);
  play_arm_case(-3, 1);

  // Runs started by START around T(s) - 2, with test-memory reads at the end
  play_start_case(-3, 2, 0);
  play_start_case(-2, 2, 1);
  play_start_case(-1, 2, 0);
  play_start_case(0, 2, 1);
  play_start_case(-2, 12, 1);
  play_start_case(-5, 1, 1);

  // Loop runs stopped around T(e) - 2
  play_stop_case(-3, 5, 7);
  play_stop_case(-2, 5, 3);
  play_stop_case(-1, 5, 4);
  play_stop_case(0, 32, 40);

  // Access during a run, START, ARM and pulses during a run, accept of played beats
  play_config(8, 1);
  mark = cycle;
  apb.write_ok(PLAY_CMD, PLAY_START);
  wait_crossings(3);
  expect_slverr(play_word_addr(5, 0, 0), 1, ~play_image[5][0][31:0]);
  expect_slverr(play_word_addr(5, 0, 1), 0);
  play_expect_status(1, 0, "loop run");
  apb.write_ok(PLAY_CMD, PLAY_START);
  cmd.send(CMD_TEST_PULSE, 0);
  apb.write_ok(PLAY_CMD, PLAY_ARM);
  play_expect_status(1, 1, "ARM during a run");
  cmd.send(CMD_TEST_PULSE, 0);
  play_expect_status(1, 1, "pulse during a run");
  begin
    int unsigned accepted;
    btp_raw_model_pkg::btp_raw_event e;
    accepted = model.raw.events_accepted;
    raw_accept();
    e = model.raw.events[accepted];
    wait_crossings(2);
    raw_accept();
    raw_drain();
    expect_true(e.last_seen, "event of played crossings not received");
    expect_true(model.raw.events[$].last_seen, "second event of played crossings not received");
  end
  play_config(3, 0);
  wait_crossings(2);

  // STOP together with START and ARM stops and disarms
  apb.write_ok(PLAY_CMD, PLAY_STOP | PLAY_START | PLAY_ARM);
  play_wait_idle(3);
  play_expect_status(0, 0, "after STOP with START and ARM");
  wait_cycles(X_FRAME_BEAT0 + 2 * PHASES);
  expect_true(play_span(mark, first, last), "loop run played nothing");
  expect_true(play_count_frames(mark, cycle, 1) == (last - first) / PHASES + 1,
              "loop run with accesses not consecutive");
  mark = cycle;
  wait_crossings(4);
  expect_true(play_count_frames(mark, cycle, 1) == 0, "played frames after STOP with START");

  // Nothing changed by the refused accesses
  play_read_back(5, 1);

  // Test-memory write meeting the start of a pulse run: the run plays the new value
  for (int delta = 0; delta <= 1; delta++) begin
    longint unsigned t_next;
    logic [31:0] value;
    value = play_image[0][0][31:0] ^ 32'h0000_0FFF;
    play_config(1, 0);
    apb.write_ok(PLAY_CMD, PLAY_ARM);
    play_next_t0(t_next);
    mark = cycle;
    fork
      cmd.send(CMD_TEST_PULSE, 0);
      apb_at(t_next + longint'(delta), 1'b1, play_word_addr(0, 0, 0), value, data, error);
    join
    expect_true(!error, $sformatf("test-memory write with first access T(t) + %0d refused", delta));
    if (!error) play_image[0][0][31:0] = value;
    wait_cycles(X_FRAME_BEAT0 + 3 * PHASES);
    expect_true(play_count_frames(mark, cycle, 1) == 1, "pulse run with a test-memory write");
  end

  // Missing ADC beats in played crossings are counted and do not change them
  play_config(6, 0);
  apb.write_ok(REG_INPUT_ERR_COUNT, 32'h0);
  apb.write_ok(PLAY_CMD, PLAY_START);
  wait_crossings(2);
  adc.drop_valid_next(0);
  wait_crossings(1);
  adc.drop_valid_next(BEATS - 1);
  wait_crossings(6);
  apb.read_ok(REG_INPUT_ERR_COUNT, data);
  expect_true(data == 2, $sformatf("INPUT_ERR_COUNT %0d after two missing beats", data));
  apb.write_ok(REG_STATUS, 32'h0000_0200);

  // Once run through a resync with a shifted strobe; the re-locking crossing counts
  play_config(20, 0);
  apb.write_ok(PLAY_CMD, PLAY_START);
  wait_crossings(5);
  adc.shift_next(3);
  cmd.send(CMD_RESYNC, 6);
  play_wait_idle(24);
  play_expect_status(0, 0, "after a run through a re-lock");
  wait_crossings(WARMUP_XINGS + 2);
  apb.write_ok(REG_STATUS, 32'h0000_0200);

  // Accept whose look-back spans the last ADC crossing and the first played one
  play_config(4, 0);
  wait_phase(2);
  apb.write_ok(PLAY_CMD, PLAY_START);
  wait_crossings(1);
  raw_accept();
  raw_drain();
  expect_true(model.raw.events[$].last_seen, "event across the run start not received");

  // Played crossings give the energies of the same crossings from the ADC
  play_compare_live(memory, 22, 6);

  // Once run with the settings taken at the start, later write ignored
  mark = cycle;
  play_config(4, 0);
  apb.write_ok(PLAY_CMD, PLAY_START);
  play_config(20, 1);
  wait_crossings(8);
  wait_cycles(X_FRAME_BEAT0 + PHASES);
  expect_true(play_count_frames(mark, cycle, 1) == 4, $sformatf(
              "run of 4 crossings played %0d", play_count_frames(mark, cycle, 1)));
  expect_read(PLAY_CFG, 32'h0000_0113);
  play_expect_status(0, 0, "after the once run");
  compare_kept_energies();

  // A START in cycle T(e) of a run of 2, while the status still shows the run,
  // has no effect. An armed test pulse of crossing e starts the next run with
  // e + 1, because the status is clear in T(e) + 1. A STOP after each probe
  // brings model and design together again should one of them differ.
  for (int probe = 0; probe < 2; probe++) begin
    longint unsigned t_next;
    longint unsigned t_end;
    play_config(2, 0);
    if (probe == 1) apb.write_ok(PLAY_CMD, PLAY_ARM);
    play_next_t0(t_next);
    mark = cycle;
    play_command_at(t_next, PLAY_START);
    t_end = t_next + 3 * PHASES;
    wait_until_cycle(t_end - PHASES + 1);
    if (probe == 0) play_command_at(t_end, PLAY_START);
    else cmd.send(CMD_TEST_PULSE, 0);
    wait_cycles(X_FRAME_BEAT0 + 4 * PHASES);
    expect_true(play_count_frames(mark, cycle, 1) == 2 + 2 * probe, $sformatf(
                "%s at T(e) of a run of 2: %0d crossings played, expected %0d",
                probe ? "test pulse" : "START",
                play_count_frames(mark, cycle, 1),
                2 + 2 * probe
                ));
    play_expect_status(0, 0, probe ? "after a pulse at T(e)" : "after START at T(e)");
    apb.write_ok(PLAY_CMD, PLAY_STOP);
    play_wait_idle(4);
    wait_cycles(X_FRAME_BEAT0 + 2 * PHASES);
  end

  // A START one cycle after T(e) starts the next run
  begin
    longint unsigned t_next;
    longint unsigned t_end;
    play_config(1, 0);
    play_next_t0(t_next);
    mark = cycle;
    play_command_at(t_next - 5, PLAY_START);
    t_end = t_next + PHASES;
    play_command_at(t_end + 1, PLAY_START);
    wait_cycles(X_FRAME_BEAT0 + 3 * PHASES);
    expect_true(play_span(mark, first, last) && first == t_next && last == t_end + PHASES &&
                play_count_frames(mark, cycle, 1) == 2, $sformatf(
                "runs started at T(s) - 5 and T(e) + 1: played T %0d to %0d, expected %0d and %0d",
                first, last, t_next, t_end + PHASES));
  end
endtask
