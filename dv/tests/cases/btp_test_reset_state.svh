// =============================================================================
// btp_test_reset_state.svh : status, counters and memories across each reset
// =============================================================================

localparam logic [19:0] RESET_TEST_WORD = 20'h80004;
localparam logic [19:0] RESET_LUT_WORD = 20'h40000 + 20'h14;
localparam logic [19:0] RESET_EVENT_NUM = 20'h000CC;

task automatic test_reset_state();
  localparam int unsigned COUNTERS = 5;
  bit [NUM_CHANNELS-1:0] channels;
  logic [31:0] data;
  logic [31:0] status_before;
  logic [31:0] counts_before[COUNTERS];
  logic [31:0] lut_before;
  logic [31:0] cfg_before;

  channels = '0;
  channels[0] = 1;
  channels[NUM_CHANNELS-1] = 1;
  setup_channels(channels, adc.baseline, 9, 0);
  apb.write_ok(REG_BCR_OFFSET, 5);
  apb.write_ok(RESET_TEST_WORD, 32'h1234_5678);
  start_and_warm_up();

  // One event for each sticky flag and counter
  adc.drop_strobe_next();
  cmd.send(CMD_L1A, 3);
  cmd.send(CMD_BCR, 0);
  cmd.send(CMD_L1A, 0);
  wait_crossings(3);
  apb.read_ok(REG_STATUS, status_before);
  expect_true(status_before[10:8] == 3'b111, $sformatf("STATUS %h after the events", status_before
              ));
  for (int i = 0; i < COUNTERS; i++) begin
    apb.read_ok(REG_MISALIGN_COUNT + 20'(4 * i), counts_before[i]);
    if (i != 3) expect_true(counts_before[i] != 0, $sformatf("counter %0d is zero", i));
  end
  apb.read_ok(RESET_LUT_WORD, lut_before);
  apb.read_ok(REG_CH_CFG, cfg_before);

  // APB reset: status, counters and memories unchanged
  wait_phase(5);
  apb_reset(4);
  apb.read_ok(REG_STATUS, data);
  expect_true(data[0] && data[10:8] == status_before[10:8], $sformatf(
              "STATUS %h after the APB reset, %h before", data, status_before));
  for (int i = 0; i < COUNTERS; i++) begin
    apb.read_ok(REG_MISALIGN_COUNT + 20'(4 * i), data);
    expect_true(data == counts_before[i], $sformatf(
                "counter %0d reads %0d after the APB reset, %0d before", i, data, counts_before[i]
                ));
  end
  expect_read(RESET_LUT_WORD, lut_before, "after the APB reset");
  expect_read(RESET_TEST_WORD, 32'h1234_5678, "after the APB reset");
  expect_read(REG_BCR_OFFSET, 0, "after the APB reset");
  setup_channels(channels, adc.baseline, 9, 0);

  // The last lane sends PRBS-31 across the core reset, which restarts its generator
  apb.write_ok(REG_LANE_MODE, 32'(3) << (2 * (NUM_LANES - 1)));
  mon.set_mode(NUM_LANES - 1, 3, apb.last_access_cycle);
  wait_crossings(4);

  // Core reset with the ADC stopped: registers work, memories and commands are refused
  adc.stop();
  wait_cycles(3);
  fork
    core_reset(60);
    begin
      wait_cycles(4);
      apb.write_ok(REG_BCR_OFFSET, 9);
      expect_read(REG_BCR_OFFSET, 9, "during the core reset");
      apb.read_ok(REG_STATUS, data);
      expect_true(data[0] == 0, $sformatf("STATUS %h during the core reset", data));
      expect_slverr(RESET_LUT_WORD, 0);
      expect_slverr(RESET_TEST_WORD, 0);
      expect_slverr(RAW_HIST_MEM, 0);
      expect_slverr(RAW_SPY_MEM, 0);
      cmd.request = 4'b0010;
      wait_cycles(3);
      cmd.request = 4'b0001;
    end
  join
  wait_cycles(4);

  // Timer unlocked and numbered 0, flags and counters cleared, the rest kept
  apb.read_ok(REG_STATUS, data);
  expect_true(data[1:0] == 2'b00 && data[10:8] == 3'b000, $sformatf(
              "STATUS %h after the core reset", data));
  expect_read(REG_XING_NUM, 0, "after the core reset");
  for (int i = 0; i < COUNTERS; i++)
    expect_read(REG_MISALIGN_COUNT + 20'(4 * i), 0, $sformatf("counter %0d after the core reset", i
                ));
  expect_read(RESET_EVENT_NUM, 0, "after the core reset");
  expect_read(RESET_LUT_WORD, lut_before, "after the core reset");
  expect_read(RESET_TEST_WORD, 32'h1234_5678, "after the core reset");
  expect_read(REG_CH_CFG, cfg_before, "after the core reset");
  expect_read(REG_BCR_OFFSET, 9, "after the core reset");

  // Lock again and run
  mon.keep_frames = 1;
  adc.start();
  wait_crossings(WARMUP_XINGS + 4);
  apb.read_ok(REG_STATUS, data);
  expect_true(data[0] == 1, "timer not locked after the core reset");
  expect_read(REG_L1A_COUNT, 0, "after an L1A during the core reset");
  begin
    int unsigned pulse[NUM_CHANNELS];
    foreach (pulse[c]) pulse[c] = channels[c] ? 900 : 0;
    queue_pulse_train(pulse, 1, 4);
  end
  wait_crossings(8);
  compare_kept_energies();
  expect_true(model.frames_checked > 0, "no frame compared");
  expect_true(mon.lane_frames[NUM_LANES-1][3] > 20, "too few PRBS-31 frames");
endtask
