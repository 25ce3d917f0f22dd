// =============================================================================
// btp_test_lock_numbers.svh : commands before lock, crossing numbers, BCR timing
// =============================================================================

localparam logic [19:0] LOCK_PLAYBACK_CMD = 20'h000E4;
localparam logic [19:0] LOCK_EVENT_NUM = 20'h000CC;

// Crossing number that follows `previous` with no BCR
function automatic int unsigned lock_next_number(int unsigned previous, int unsigned orbit);
  return (previous == orbit - 1 || previous == (1 << XING_W) - 1) ? 0 : previous + 1;
endfunction

// Number in the header of the crossing that started in cycle t0
function automatic int lock_number_at(longint unsigned t0);
  btp_frame_t f;
  if (!frame_of(t0, 0, f)) return -1;
  return int'(f.header[31:20]);
endfunction

task automatic test_lock_numbers();
  localparam int unsigned ORBIT = 20;
  localparam int unsigned LOCK_OFFSET = 7;
  localparam int unsigned HIGH_OFFSET = 4090;
  bit [NUM_CHANNELS-1:0] channels;
  bit [3:0] early[6] = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0011, 4'b1100};
  logic [31:0] data;
  logic [31:0] unused;
  bit error;
  longint unsigned t_lock;
  longint unsigned t0;
  int number;
  int expected;
  int unsigned wraps_orbit;
  int unsigned wraps_top;

  channels = '0;
  channels[0] = 1;
  channels[NUM_CHANNELS-1] = 1;
  setup_channels(channels, adc.baseline, 9, 0);
  apb.write_ok(REG_ORBIT_LEN, ORBIT);
  apb.write_ok(REG_BCR_OFFSET, LOCK_OFFSET);
  apb.write_ok(LOCK_PLAYBACK_CMD, 32'h1);
  mon.keep_frames = 1;

  // Commands before the lock: ignored and not counted
  foreach (early[i]) begin
    wait_cycles(2);
    cmd.request = early[i];
    wait_cycles(1);
  end
  wait_cycles(4);
  apb.read_ok(REG_STATUS, data);
  expect_true(data[1:0] == 2'b00 && data[10:8] == 3'b000, $sformatf(
              "STATUS %h after commands before the lock", data));
  expect_true(data[19] == 1'b1, "PLAYBACK_ARMED lost to a test pulse before the lock");
  expect_read(REG_CMD_ERR_COUNT, 0, "after commands before the lock");
  expect_read(REG_L1A_COUNT, 0, "after an L1A before the lock");
  expect_read(LOCK_EVENT_NUM, 0, "after an L1A before the lock");

  // A BCR with the locking strobe numbers the first crossing, unchecked
  fork
    cmd.send(CMD_BCR, 0);
  join_none
  adc.start();
  @(adc.xing_start);
  t_lock = adc.last_t0;
  wait_crossings(6);
  apb.read_ok(REG_STATUS, data);
  expect_true(data[0] && data[19], $sformatf("STATUS %h after the lock", data));
  apb.write_ok(LOCK_PLAYBACK_CMD, 32'h4);
  wait_crossings(WARMUP_XINGS + 4);
  expect_read(REG_MISALIGN_COUNT, 0, "after a BCR with the locking strobe");
  expect_read(REG_CMD_ERR_COUNT, 0, "after the lock");
  apb.read_ok(REG_STATUS, data);
  expect_true(data[8] == 1'b0, "STATUS.MISALIGNED set by a BCR with the locking strobe");
  number = lock_number_at(t_lock);
  expect_true(number == LOCK_OFFSET, $sformatf(
              "locking crossing numbered %0d, expected %0d", number, LOCK_OFFSET));

  // Numbers above ORBIT_LEN - 1 run up to 4095 and wrap to 0
  apb.write_ok(REG_BCR_OFFSET, HIGH_OFFSET);
  wait_crossings(1);
  wait_phase(4);
  cmd.send(CMD_BCR, 0);
  wait_crossings(3 * ORBIT);
  mon.frames.delete();
  wait_crossings(2);
  begin
    int previous;
    wraps_orbit = 0;
    wraps_top   = 0;
    previous    = -1;
    wait_crossings(2 * ORBIT);
    foreach (mon.frames[i]) begin
      int unsigned current;
      if (mon.frames[i].lane != 0) continue;
      current = mon.frames[i].header[31:20];
      if (previous >= 0) begin
        expect_true(current == lock_next_number(previous, ORBIT), $sformatf(
                    "crossing %0d follows %0d with ORBIT_LEN %0d", current, previous, ORBIT));
        if (current == 0 && previous == ORBIT - 1) wraps_orbit++;
      end
      previous = int'(current);
    end
  end

  // The top wrap happened before the window above, so it is seen in a new BCR run
  mon.frames.delete();
  wait_crossings(1);
  wait_phase(4);
  cmd.send(CMD_BCR, 0);
  t0 = adc.last_t0;
  wait_crossings(16);
  for (int i = 0; i < 10; i++) begin
    int now_number;
    int next_number;
    now_number  = lock_number_at(t0 + longint'(i * PHASES));
    next_number = lock_number_at(t0 + longint'((i + 1) * PHASES));
    if (i == 0)
      expect_true(now_number == HIGH_OFFSET, $sformatf(
                  "BCR crossing numbered %0d, expected %0d", now_number, HIGH_OFFSET));
    expect_true(now_number >= 0 && next_number == int'(lock_next_number(now_number, ORBIT)),
                $sformatf("crossing %0d follows %0d", next_number, now_number));
    if (now_number == (1 << XING_W) - 1 && next_number == 0) wraps_top++;
  end
  expect_true(wraps_orbit > 0, "no wrap at ORBIT_LEN - 1");
  expect_true(wraps_top == 1, $sformatf("%0d wraps after 4095", wraps_top));

  // BCR_OFFSET written around T(n) - 1 of a BCR crossing n
  apb.write_ok(REG_ORBIT_LEN, ORBIT_DEFAULT);
  for (int d = -2; d <= 1; d++) begin
    int unsigned old_offset;
    int unsigned new_offset;
    old_offset = 100 + 10 * (d + 2);
    new_offset = old_offset + 5;
    apb.write_ok(REG_BCR_OFFSET, old_offset);
    mon.frames.delete();
    next_crossing_t0(t0);
    fork
      apb_at(t0 + longint'(d), 1'b1, REG_BCR_OFFSET, new_offset, unused, error);
      cmd.send(CMD_BCR, 0);
    join
    expect_true(!error && apb.last_access_cycle == t0 + longint'(d), $sformatf(
                "BCR_OFFSET write at %0d, wanted %0d", apb.last_access_cycle, t0 + longint'(d)));
    wait_crossings(8);
    expected = (d <= -1) ? int'(new_offset) : int'(old_offset);
    number   = lock_number_at(t0);
    expect_true(number == expected, $sformatf(
                "BCR_OFFSET written at T(n) + (%0d): crossing n numbered %0d, expected %0d",
                d,
                number,
                expected
                ));
  end

  // ORBIT_LEN written around T(n) - 1, ending the orbit at crossing n - 1
  for (int d = -2; d <= 1; d++) begin
    int unsigned offset;
    offset = 300 + 10 * (d + 2);
    apb.write_ok(REG_ORBIT_LEN, ORBIT_DEFAULT);
    apb.write_ok(REG_BCR_OFFSET, offset);
    mon.frames.delete();
    next_crossing_t0(t0);
    cmd.send(CMD_BCR, 0);

    // Crossing t0 + 3 crossings follows number offset + 2
    t0 = t0 + 3 * PHASES;
    apb_at(t0 + longint'(d), 1'b1, REG_ORBIT_LEN, offset + 3, unused, error);
    expect_true(!error && apb.last_access_cycle == t0 + longint'(d), $sformatf(
                "ORBIT_LEN write at %0d, wanted %0d", apb.last_access_cycle, t0 + longint'(d)));
    wait_crossings(8);
    expected = (d <= -1) ? 0 : int'(offset + 3);
    number   = lock_number_at(t0);
    expect_true(number == expected, $sformatf(
                "ORBIT_LEN written at T(n) + (%0d): crossing n numbered %0d, expected %0d",
                d,
                number,
                expected
                ));
  end
  apb.write_ok(REG_ORBIT_LEN, ORBIT_DEFAULT);
  wait_crossings(4);
endtask
