// =============================================================================
// btp_test_playback_edges.svh : playback stop, settings and test-memory edges
// =============================================================================

localparam int unsigned EDGE_WORD = 0;
localparam logic [31:0] EDGE_FLIP = 32'h0000_0FFF;

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
// Every failure is printed here as well, because the model stops printing
// reports after its first few.
function automatic void edge_expect(bit condition, string text);
  if (!condition) $display("EDGE CHECK FAILED cycle %0d: %s", cycle, text);
  expect_true(condition, text);
endfunction

task automatic edge_status_at(longint unsigned access, bit running, bit check_armed, bit armed,
                              string what);
  logic [31:0] data;
  bit error;
  apb_at(access, 1'b0, REG_STATUS, 32'h0, data, error);
  edge_expect(!error && data[PLAY_ST_RUNNING] == running, $sformatf(
              "%s: STATUS %h in cycle %0d, expected PLAYBACK %b", what, data, access, running));
  if (check_armed)
    edge_expect(data[PLAY_ST_ARMED] == armed, $sformatf(
                "%s: STATUS %h in cycle %0d, expected PLAYBACK_ARMED %b", what, data, access, armed
                ));
endtask

task automatic edge_write_at(longint unsigned access, logic [19:0] addr, logic [31:0] value,
                             string what);
  logic [31:0] unused;
  bit error;
  apb_at(access, 1'b1, addr, value, unused, error);
  edge_expect(!error && apb.last_access_cycle == access, $sformatf(
              "%s: write %h to %h in cycle %0d, pslverr %b, wanted cycle %0d",
              what,
              value,
              addr,
              apb.last_access_cycle,
              error,
              access
              ));
endtask

function automatic logic [31:0] edge_cfg_value(int unsigned crossings, bit loop);
  return {23'd0, loop, 3'd0, 5'(crossings - 1)};
endfunction

// Played frames of lane 0 from `mark` on, with the T(n) of the first
function automatic int unsigned edge_played(longint unsigned mark, output longint unsigned first);
  longint unsigned last;
  if (!play_span(mark, first, last)) first = 0;
  return play_count_frames(mark, cycle, 1);
endfunction

// -----------------------------------------------------------------------------
// STOP after an accepted test pulse
// -----------------------------------------------------------------------------
// Pulse at T(t), STOP with access cycle T(t) + offset, STATUS read at the
// relative cycles of one pass. The run would start with s = t + 1.
task automatic edge_stop_case(int offset, int unsigned pass);
  longint unsigned t_pulse;
  longint unsigned mark;
  longint unsigned first;
  int unsigned played;
  int unsigned expected_played;
  int end_rel;
  int candidates[$];
  int reads[$];
  string what;

  what = $sformatf("STOP at T(t) + %0d", offset);
  $display("EDGE CASE cycle %0d: %s", cycle, what);
  if (offset <= 0) expected_played = 0;
  else if (offset <= int'(PHASES - PLAY_CMD_LEAD)) expected_played = 0;
  else expected_played = 1;
  end_rel = int'(PHASES) * (1 + int'(expected_played));

  if (pass == 0) candidates = '{1, offset + 2, end_rel, end_rel + 2};
  else candidates = '{2, offset + 3, end_rel + 1, end_rel - 1};
  candidates.sort();
  foreach (candidates[i]) begin
    int r;
    r = candidates[i];
    if (r < -8 || (r >= offset - 1 && r <= offset + 1)) continue;
    if (reads.size() != 0 && r < reads[$] + 2) continue;
    reads.push_back(r);
  end

  play_config(4, 1);
  apb.write_ok(PLAY_CMD, PLAY_ARM);
  play_next_t0(t_pulse);
  mark = cycle;
  fork
    cmd.send(CMD_TEST_PULSE, 0);
    begin
      bit stopped;
      stopped = 0;
      foreach (reads[i]) begin
        if (!stopped && reads[i] > offset) begin
          play_command_at(t_pulse + longint'(offset), PLAY_STOP);
          stopped = 1;
        end
        edge_status_at(t_pulse + longint'(reads[i]),
                       offset > 0 && reads[i] >= int'(PULSE_STATUS_LEAD) && reads[i] <= end_rel,
                       reads[i] >= 3 && reads[i] > offset, 1'b0, what);
      end
      if (!stopped) play_command_at(t_pulse + longint'(offset), PLAY_STOP);
    end
  join
  wait_until_cycle(t_pulse + 3 * PHASES + X_FRAME_BEAT0 + 2);
  played = edge_played(mark, first);
  edge_expect(played == expected_played, $sformatf(
              "%s: %0d crossings played, expected %0d", what, played, expected_played));
  if (expected_played != 0)
    edge_expect(first == t_pulse + PHASES, $sformatf(
                "%s: played crossing at T %0d, expected %0d", what, first, t_pulse + PHASES));
  play_expect_status(0, 0, what);
endtask

// -----------------------------------------------------------------------------
// PLAYBACK_CFG next to a start
// -----------------------------------------------------------------------------
// The run starts with crossing s, by a START at T(s) - 5 or a pulse in s - 1,
// and PLAYBACK_CFG changes from `before` to `after` in the access cycle given
// relative to the capture cycle. A STOP ends a loop run after LOOP_XINGS.
localparam int unsigned EDGE_LOOP_XINGS = 7;

task automatic edge_cfg_case(bit by_pulse, int offset, int unsigned before_xings, bit before_loop,
                             int unsigned after_xings, bit after_loop);
  longint unsigned t_next;
  longint unsigned t_start;
  longint unsigned capture;
  longint unsigned mark;
  longint unsigned first;
  int unsigned played;
  int unsigned expected;
  bit applies;
  bit loop;
  int unsigned xings;
  string what;

  what = $sformatf(
      "PLAYBACK_CFG at %s + %0d, %0d%s to %0d%s",
      by_pulse ? "T(t)" : "START",
      offset,
      before_xings,
      before_loop ? " loop" : "",
      after_xings,
      after_loop ? " loop" : ""
  );
  $display("EDGE CASE cycle %0d: %s", cycle, what);
  applies = offset < 0;
  loop = applies ? after_loop : before_loop;
  xings = applies ? after_xings : before_xings;
  expected = loop ? EDGE_LOOP_XINGS : xings;

  apb.write_ok(PLAY_CFG, edge_cfg_value(before_xings, before_loop));
  if (by_pulse) apb.write_ok(PLAY_CMD, PLAY_ARM);
  play_next_t0(t_next);
  mark = cycle;
  if (by_pulse) begin
    capture = t_next;
    t_start = t_next + PHASES;
  end else begin
    t_next  = t_next + PHASES;
    capture = t_next - 5;
    t_start = t_next;
  end

  fork
    if (by_pulse) cmd.send(CMD_TEST_PULSE, 0);
    begin
      if (offset < 0) begin
        edge_write_at(capture + longint'(offset), PLAY_CFG, edge_cfg_value(after_xings, after_loop),
                      what);
        if (!by_pulse) play_command_at(capture, PLAY_START);
      end else begin
        if (!by_pulse) play_command_at(capture, PLAY_START);
        edge_write_at(capture + longint'(offset), PLAY_CFG, edge_cfg_value(after_xings, after_loop),
                      what);
      end
      play_command_at(t_start + PHASES * EDGE_LOOP_XINGS - PLAY_CMD_LEAD, PLAY_STOP);
    end
  join
  wait_until_cycle(t_start + PHASES * (EDGE_LOOP_XINGS + 1) + X_FRAME_BEAT0 + 2);
  played = edge_played(mark, first);
  edge_expect(played == expected && first == t_start, $sformatf(
              "%s: %0d crossings played from T %0d, expected %0d from %0d",
              what,
              played,
              first,
              expected,
              t_start
              ));
  play_expect_status(0, 0, what);
endtask

// -----------------------------------------------------------------------------
// PLAYBACK_CMD during a core reset
// -----------------------------------------------------------------------------
// The core reset is low in cycles N to N + RESET_LOW - 1. Commands are written
// in its first, two middle and its last cycle and must be refused, then STATUS
// is read with its setup in the first cycle after the reset. With `control`
// set, the last command comes one cycle earlier and an ARM with its access
// cycle in the first cycle after the reset must take.
localparam int unsigned EDGE_RESET_LOW = 12;

task automatic edge_reset_case(bit control);
  longint unsigned low;
  longint unsigned mark;
  longint unsigned first;
  logic [31:0] commands[4] = '{PLAY_START | PLAY_ARM, PLAY_ARM, PLAY_START, PLAY_START | PLAY_ARM};
  int offsets[4] = '{0, 4, 8, EDGE_RESET_LOW - 1};

  if (control) offsets[3] = EDGE_RESET_LOW - 2;
  play_config(3, 0);
  play_expect_status(0, 0, "before the core reset");
  low = cycle + 6;
  fork
    begin
      wait_until_cycle(low - 1);
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (EDGE_RESET_LOW) @(posedge clk);
      rst_n <= 1'b1;
    end
    begin
      foreach (offsets[i]) begin
        logic [31:0] unused;
        bit error;
        apb_at(low + longint'(offsets[i]), 1'b1, PLAY_CMD, commands[i], unused, error);
        edge_expect(error && apb.last_access_cycle == low + longint'(offsets[i]), $sformatf(
                    "PLAYBACK_CMD %h in cycle %0d of the core reset: pslverr %b in cycle %0d",
                    commands[i],
                    offsets[i],
                    error,
                    apb.last_access_cycle
                    ));
      end
      if (control) play_command_at(low + EDGE_RESET_LOW, PLAY_ARM);
      else edge_status_at(low + EDGE_RESET_LOW + 1, 1'b0, 1'b1, 1'b0, "right after the reset");
    end
  join
  wait_crossings(WARMUP_XINGS + 2);
  play_expect_status(0, control, "after the core reset");
  mark = cycle;
  cmd.send(CMD_TEST_PULSE, 0);
  wait_cycles(X_FRAME_BEAT0 + 5 * PHASES);
  edge_expect(edge_played(mark, first) == (control ? 3 : 0), $sformatf(
              "%s: %0d crossings played after the reset",
              control ? "ARM after the reset" : "commands during the reset",
              edge_played(
                  mark, first
              )
              ));
  play_expect_status(0, 0, "after the pulse that followed the reset");
endtask

// -----------------------------------------------------------------------------
// Test-memory access at a pulse followed by a re-lock
// -----------------------------------------------------------------------------
// Pulse in crossing t, re-locking strobe at T(t) + relock, test-memory access
// with first access cycle T(t) + offset to word EDGE_WORD of beat 0 of
// test-memory crossing 0, which the first played crossing plays. That is the
// re-locking crossing r, or r + 1 when the strobe comes less than three cycles
// after the pulse. A relock of 1 needs the resync before the pulse, so the
// strobe of crossing t is dropped and the resync is sent in the phase before
// it. Otherwise the resync follows the pulse by one cycle.
localparam int unsigned EDGE_RUN_XINGS = 4;
localparam int unsigned EDGE_RUN_PLAYED = WARMUP_XINGS + 10;

task automatic edge_memory_case(int unsigned relock, int offset, bit write);
  longint unsigned t_pulse;
  longint unsigned t_relock;
  longint unsigned t_start;
  longint unsigned mark;
  longint unsigned first;
  logic [31:0] old_word;
  logic [31:0] new_word;
  logic [31:0] data;
  bit error;
  bit admitted;
  bit written;
  int unsigned nonzero;
  string what;

  what = $sformatf(
      "test-memory %s at T(t) + %0d, re-lock at T(t) + %0d",
      write ? "write" : "read",
      offset,
      relock
  );
  $display("EDGE CASE cycle %0d: %s", cycle, what);
  admitted = offset < int'(PULSE_STATUS_LEAD);
  old_word = play_image[0][0][32*EDGE_WORD+:32];
  new_word = old_word ^ EDGE_FLIP;
  written  = 0;

  play_config(EDGE_RUN_XINGS, 1);
  apb.write_ok(PLAY_CMD, PLAY_ARM);
  wait_crossings(1);
  wait_phase(1);
  t_pulse  = adc.last_t0 + 2 * PHASES;
  t_relock = t_pulse + relock;
  t_start  = relock < PULSE_START_LEAD ? t_relock + PHASES : t_relock;
  mark     = cycle;

  fork
    begin
      if (relock == 1) begin
        cmd.send(CMD_RESYNC, PHASES - 1);
        adc.drop_strobe_next();
        cmd.send(CMD_TEST_PULSE, 0);
      end else begin
        @(adc.xing_start);
        fork
          cmd.send(CMD_TEST_PULSE, 0);
          cmd.send(CMD_RESYNC, 1);
        join
      end
      adc.shift_next(int'(relock) - int'(PHASES));
    end
    begin
      apb_at(t_pulse + longint'(offset), write, play_word_addr(0, 0, EDGE_WORD), new_word, data,
             error);
      if (admitted) begin
        edge_expect(!error, $sformatf("%s: refused", what));
        edge_expect(apb.last_access_cycle <= t_pulse + longint'(offset) + TEST_ACCESS_MAX,
                    $sformatf(
                    "%s: pready %0d cycles after the first access cycle",
                    what,
                    apb.last_access_cycle - (t_pulse + longint'(offset))
                    ));
        if (!write)
          edge_expect(data === old_word, $sformatf("%s: read %h, holds %h", what, data, old_word));
        written = write && !error;
      end else begin
        edge_expect(error && apb.last_access_cycle == t_pulse + longint'(offset), $sformatf(
                    "%s: pslverr %b in cycle %0d, expected pslverr in the first access cycle",
                    what,
                    error,
                    apb.last_access_cycle
                    ));
      end
      edge_status_at(t_start + PHASES, 1'b1, 1'b1, 1'b0, what);
    end
  join
  if (written) play_image[0][0][32*EDGE_WORD+:32] = new_word;

  // Freeze the raw history in crossing s + 1, so that it ends with s + 2
  edge_write_at(t_start + PHASES + 4, RAW_FREEZE_CMD, FREEZE_TRIGGER_RAW, what);
  wait_status_bit(RAW_ST_RAW_FROZEN, 1, 4, what);
  apb.read_ok(RAW_RAW_POS, data);
  begin
    int unsigned position;
    logic [31:0] played_word;
    position = (int'(data[7:0]) + HIST_XINGS - 2) % HIST_XINGS;
    apb.read_ok(RAW_HIST_MEM + 20'(32'h40 * 8 * position + 4 * EDGE_WORD), played_word);
    edge_expect(played_word === play_image[0][0][32*EDGE_WORD+:32], $sformatf(
                "%s: first played beat has %h, expected %h",
                what,
                played_word,
                play_image[0][0][32*EDGE_WORD+:32]
                ));
  end
  freeze_command(FREEZE_UNFREEZE_RAW);

  // Let the loop replay the memory past the warm-up of the re-lock
  wait_until_cycle(t_start + PHASES * EDGE_RUN_PLAYED - 6);
  play_command_at(t_start + PHASES * EDGE_RUN_PLAYED - PLAY_CMD_LEAD, PLAY_STOP);
  edge_status_at(t_start + PHASES * EDGE_RUN_PLAYED, 1'b1, 1'b0, 1'b0, what);
  edge_status_at(t_start + PHASES * EDGE_RUN_PLAYED + 2, 1'b0, 1'b0, 1'b0, what);
  wait_cycles(X_FRAME_BEAT0 + 2 * PHASES);
  edge_expect(edge_played(mark, first) == EDGE_RUN_PLAYED && first == t_start, $sformatf(
              "%s: %0d crossings played from T %0d, expected %0d from %0d",
              what,
              edge_played(
                  mark, first
              ),
              first,
              EDGE_RUN_PLAYED,
              t_start
              ));
  nonzero = 0;
  foreach (mon.frames[i]) begin
    if (mon.frames[i].lane != 0 || mon.frames[i].cycle < mark ||
        mon.frames[i].header[PLAY_HEADER_BIT] !== 1'b1)
      continue;
    for (int c = 0; c < NUM_CHANNELS; c++) if (mon.frames[i].energy[c] != 0) nonzero++;
  end
  edge_expect(nonzero != 0, $sformatf("%s: no non-zero played energy", what));
  apb.read_ok(play_word_addr(0, 0, EDGE_WORD), data);
  edge_expect(data === play_image[0][0][32*EDGE_WORD+:32], $sformatf(
              "%s: test memory holds %h afterwards, expected %h",
              what,
              data,
              play_image[0][0][32*EDGE_WORD+:32]
              ));
  apb.write_ok(REG_STATUS, 32'h0000_0F00);
endtask

// -----------------------------------------------------------------------------
// START in the pulse cycle, followed by a re-lock
// -----------------------------------------------------------------------------
// A START with access cycle T(t) meets an accepted pulse of crossing t, and the
// re-locking strobe comes at T(t) + relock. The run starts as for the pulse,
// so a strobe two cycles after the pulse moves it to crossing r + 1 although
// the START alone would have started it with r.
task automatic edge_start_pulse_case(int unsigned relock);
  longint unsigned t_pulse;
  longint unsigned t_relock;
  longint unsigned t_start;
  longint unsigned t_end;
  longint unsigned mark;
  longint unsigned first;
  int unsigned played;
  string what;

  what = $sformatf("START at T(t) with the pulse, re-lock at T(t) + %0d", relock);
  $display("EDGE CASE cycle %0d: %s", cycle, what);
  play_config(EDGE_RUN_XINGS, 0);
  apb.write_ok(PLAY_CMD, PLAY_ARM);
  wait_crossings(1);
  wait_phase(1);
  t_pulse  = adc.last_t0 + 2 * PHASES;
  t_relock = t_pulse + relock;
  t_start  = relock < PULSE_START_LEAD ? t_relock + PHASES : t_relock;
  t_end    = t_start + PHASES * EDGE_RUN_XINGS;
  mark     = cycle;

  fork
    begin
      @(adc.xing_start);
      fork
        cmd.send(CMD_TEST_PULSE, 0);
        cmd.send(CMD_RESYNC, 1);
      join
      adc.shift_next(int'(relock) - int'(PHASES));
    end
    begin
      play_command_at(t_pulse, PLAY_START);
      edge_status_at(t_pulse + PULSE_STATUS_LEAD, 1'b1, 1'b0, 1'b0, what);
      edge_status_at(t_end, 1'b1, 1'b1, 1'b0, what);
      edge_status_at(t_end + 2, 1'b0, 1'b1, 1'b0, what);
    end
  join
  wait_cycles(X_FRAME_BEAT0 + 2 * PHASES);
  played = edge_played(mark, first);
  edge_expect(played == EDGE_RUN_XINGS && first == t_start, $sformatf(
              "%s: %0d crossings played from T %0d, expected %0d from %0d",
              what,
              played,
              first,
              EDGE_RUN_XINGS,
              t_start
              ));
  play_expect_status(0, 0, what);
  apb.write_ok(REG_STATUS, 32'h0000_0F00);
endtask

// -----------------------------------------------------------------------------
// Test
// -----------------------------------------------------------------------------
task automatic test_playback_edges();
  bit [NUM_CHANNELS-1:0] channels;
  btp_xing_data_t memory[$];
  int relocks[4] = '{1, 2, 5, 10};

  channels = '1;
  channels[3] = 0;
  channels[NUM_CHANNELS-2] = 0;
  setup_channels(channels, adc.baseline, 7, 0);
  mon.keep_frames = 1;
  for (int x = 0; x < EDGE_RUN_XINGS; x++) memory.push_back(play_random_xing());
  play_add_pulse(memory, 1, 2, 1500, 0);
  for (int x = EDGE_RUN_XINGS; x < 8; x++) memory.push_back(play_random_xing());
  foreach (memory[x]) play_load(x, memory[x]);
  raw_feed_start();
  start_and_warm_up();

  // STOP in every cycle from before the pulse to the first played crossing
  for (int offset = -3; offset <= int'(PHASES - 1); offset++) begin
    edge_stop_case(offset, 0);
    edge_stop_case(offset, 1);
  end

  // PLAYBACK_CFG next to a START and a pulse
  for (int offset = -2; offset <= 2; offset += 4) begin
    edge_cfg_case(0, offset, 2, 0, 5, 1);
    edge_cfg_case(0, offset, 5, 1, 3, 0);
  end
  for (int offset = -2; offset <= 2; offset++) begin
    edge_cfg_case(1, offset, 2, 0, 5, 1);
    edge_cfg_case(1, offset, 5, 1, 3, 0);
  end

  // PLAYBACK_CMD while rst_n is low, then an ARM right after the reset
  edge_reset_case(0);
  edge_reset_case(1);

  // Crossing numbers restart at the core reset, so only the frames from here
  // on are compared by number at the end
  mon.frames.delete();

  // Test-memory reads and writes around a pulse that re-locks
  foreach (relocks[i]) begin
    for (int offset = -2; offset <= 3; offset++) begin
      edge_memory_case(relocks[i], offset, 0);
      edge_memory_case(relocks[i], offset, 1);
    end
  end

  // START in the pulse cycle before a re-lock
  edge_start_pulse_case(2);
  edge_start_pulse_case(5);

  play_read_back(0, 8);
  compare_kept_energies();
endtask
