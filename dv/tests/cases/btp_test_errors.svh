// =============================================================================
// btp_test_errors.svh : input and command errors, counted and flagged
// =============================================================================

task automatic read_counter(logic [19:0] addr, output int unsigned value);
  logic [31:0] data;
  wait_cycles(8);
  apb.read_ok(addr, data);
  value = data;
endtask

// Frames of lane 0 after `from` keep one crossing every 11 cycles, at the
// latency of the crossings the ADC model started
function automatic void errors_expect_timing(longint unsigned from, string what);
  int unsigned count;
  count = 0;
  foreach (mon.frames[i]) begin
    longint unsigned t0;
    if (mon.frames[i].lane != 0 || mon.frames[i].cycle < from) continue;
    count++;
    expect_true((longint'(mon.frames[i].cycle) - longint'(X_FRAME_BEAT0) - longint'(adc.last_t0)) %
                    longint'(PHASES) == 0, $sformatf(
                "%s: frame at cycle %0d is off the strobe timing", what, mon.frames[i].cycle));
    expect_true(model.crossing_time(mon.frames[i].header[31:20], t0) &&
                    t0 + X_FRAME_BEAT0 == mon.frames[i].cycle, $sformatf(
                "%s: frame of crossing %0d at cycle %0d", what, mon.frames[i].header[31:20],
                mon.frames[i].cycle));
  end
  expect_true(count >= 3, $sformatf("%s: %0d frames seen", what, count));
endfunction

task automatic test_errors();
  int unsigned count_before;
  int unsigned count_after;
  logic [31:0] data;
  longint unsigned mark;
  bit [NUM_CHANNELS-1:0] channels;
  int unsigned height[NUM_CHANNELS];

  // A channel in the first and in the last beat, so that a dropped beat
  // carries an enabled channel
  channels = '0;
  channels[0] = 1;
  channels[NUM_CHANNELS-1] = 1;
  setup_channels(channels, adc.baseline, 9, 0);
  foreach (height[c]) height[c] = channels[c] ? 1500 : 0;
  mon.keep_frames = 1;
  start_and_warm_up();
  apb.read_ok(REG_INPUT_ERR_COUNT, data);
  expect_true(data == 0, "input errors count_before any injection");

  // Input errors, one cycle each, in a crossing that carries a pulse
  for (int kind = 0; kind < 4; kind++) begin
    read_counter(REG_INPUT_ERR_COUNT, count_before);
    apb.write_ok(REG_STATUS, 32'h0000_0200);
    mark = cycle;
    queue_pulse_train(height, 1, 3);
    case (kind)
      0: adc.drop_strobe_next();
      1: adc.extra_strobe_next(5);
      2: adc.drop_valid_next(LAST_BEAT);
      default: adc.extra_valid_next(PHASES - 1);
    endcase
    wait_crossings(3);
    read_counter(REG_INPUT_ERR_COUNT, count_after);
    expect_true(count_after == count_before + 1, $sformatf(
                "input error kind %0d counted %0d", kind, count_after - count_before));
    apb.read_ok(REG_STATUS, data);
    expect_true(data[9] == 1, $sformatf("STATUS.INPUT_ERROR not set by kind %0d", kind));
    expect_true(data[0] == 1, "timer lost lock");
    apb.read_ok(REG_XING_NUM, data);
    wait_crossings(4);
    errors_expect_timing(mark, $sformatf("input error kind %0d", kind));
    compare_kept_energies();
    mon.frames.delete();
  end

  // W1C
  apb.write_ok(REG_STATUS, 32'h0000_0200);
  apb.read_ok(REG_STATUS, data);
  expect_true(data[9] == 0, "STATUS.INPUT_ERROR not cleared");

  // Command errors
  read_counter(REG_CMD_ERR_COUNT, count_before);
  cmd.send(CMD_L1A, 3);
  cmd.send(CMD_BCR, 5);
  cmd.send(CMD_TEST_PULSE, 10);
  cmd.send_raw(4'b0011, 0);
  cmd.send_raw(4'b1001, 4);
  cmd.send_raw(4'b0110, 0);
  wait_crossings(2);
  read_counter(REG_CMD_ERR_COUNT, count_after);
  expect_true(count_after == count_before + 6, $sformatf(
              "%0d command errors counted for 6", count_after - count_before));
  apb.read_ok(REG_STATUS, data);
  expect_true(data[10] == 1, "STATUS.CMD_ERROR not set");
  expect_true(data[1] == 0, "resync accepted with a command error");

  // Accepted L1A and read-clear counters
  read_counter(REG_L1A_COUNT, count_before);
  cmd.send(CMD_L1A, 0);
  cmd.send(CMD_L1A, 0);
  read_counter(REG_L1A_COUNT, count_after);
  expect_true(count_after == count_before + 2, $sformatf(
              "L1A_COUNT grew by %0d for 2", count_after - count_before));
  apb.write_ok(REG_L1A_COUNT, 32'h1234);
  read_counter(REG_L1A_COUNT, count_after);
  expect_true(count_after == 0, "L1A_COUNT not cleared by a write");
  apb.write_ok(REG_CMD_ERR_COUNT, 0);
  apb.write_ok(REG_STATUS, 32'h0000_0400);
  wait_crossings(20);
  expect_true(mon.latency_min == LATENCY_CYCLES && mon.latency_max == LATENCY_CYCLES,
              "latency changed by errors");
endtask
