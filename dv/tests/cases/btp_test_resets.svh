// =============================================================================
// btp_test_resets.svh : core and APB resets in mid-traffic
// =============================================================================

task automatic test_resets();
  bit [NUM_CHANNELS-1:0] channels;
  int unsigned height[NUM_CHANNELS];
  logic [31:0] data;
  bit error;

  channels = '0;
  channels[3] = 1;
  channels[NUM_CHANNELS-2] = 1;
  setup_channels(channels, adc.baseline, 9, 0);
  apb.write_ok(REG_LANE_CONST0, 32'hA5A5_0F0F);
  start_and_warm_up();
  foreach (height[c]) height[c] = channels[c] ? 1200 : 0;

  // Core reset at several phases, with the error flags and counters set
  // before it, and an APB access right after it ends
  for (int round = 0; round < 3; round++) begin
    queue_pulse_train(height, round, 4);
    adc.extra_valid_next(PHASES - 1);
    cmd.send(CMD_L1A, 3);
    cmd.send(CMD_BCR, 0);
    wait_crossings(1);
    apb.read_ok(REG_STATUS, data);
    expect_true(data[10:8] == 3'b111, $sformatf("STATUS %h before the core reset", data));
    for (int i = 0; i < 3; i++) begin
      apb.read_ok(REG_MISALIGN_COUNT + 20'(4 * i), data);
      expect_true(data != 0, $sformatf("counter %h is 0 before the core reset", REG_MISALIGN_COUNT
                                       + 20'(4 * i)));
    end
    wait_phase(3 * round + 2);
    core_reset(5 + 7 * round);
    apb.read(REG_ID, data, error);
    expect_true(!error && data == 32'h4254_5047, "ID read right after the core reset");
    apb.read_ok(REG_STATUS, data);
    expect_true(data[10:8] == 3'b000, $sformatf("status flags survived the core reset: %h", data));
    for (int i = 0; i < 3; i++) begin
      apb.read_ok(REG_MISALIGN_COUNT + 20'(4 * i), data);
      expect_true(data == 0, $sformatf("counter %h reads %0d after the core reset",
                                       REG_MISALIGN_COUNT + 20'(4 * i), data));
    end
    apb.read_ok(REG_MASK0, data);
    expect_true(data[3] == 0, "configuration lost in the core reset");
    wait_crossings(WARMUP_XINGS + 4);
    queue_pulse_train(height, 1, 4);
    wait_crossings(6);
  end

  // LUT access during core reset completes with PSLVERR
  fork
    core_reset(40);
    begin
      wait_cycles(4);
      apb.read(REG_LUT + 20'h1000 * 3 + 20'd8, data, error);
      expect_true(error, "LUT read during core reset without pslverr");
      apb.write(REG_LUT + 20'h1000 * 3 + 20'd8, 32'h11, error);
      expect_true(error, "LUT write during core reset without pslverr");
    end
  join
  wait_crossings(WARMUP_XINGS + 4);
  apb.read_ok(REG_LUT + 20'h1000 * 3 + 20'd8, data);
  expect_true(data == 32'h0B0A_0908, $sformatf("LUT word changed by a refused write: %h", data));

  // APB reset: defaults, traffic keeps running
  apb.write_ok(REG_ORBIT_LEN, 100);
  wait_crossings(4);
  wait_phase(6);
  apb_reset(6);
  apb.read(REG_MASK0, data, error);
  expect_true(!error && data == (NUM_CHANNELS >= 32 ? 32'hFFFF_FFFF : 32'((1 << NUM_CHANNELS) - 1)),
              $sformatf("MASK0 %h after the APB reset", data));
  expect_read(REG_ORBIT_LEN, ORBIT_DEFAULT);
  expect_read(REG_LANE_MODE, 0);
  expect_read(REG_LANE_CONST0, 0);
  expect_read(REG_CH_CFG + 4 * 3, 0);
  expect_read(REG_COEF + 4, 0);
  apb.read_ok(REG_STATUS, data);
  expect_true(data[0] == 1, "timer unlocked by the APB reset");
  wait_crossings(8);

  // Channels work again once configured
  setup_channels(channels, adc.baseline, 9, 0);
  wait_crossings(WARMUP_XINGS + 2);
  queue_pulse_train(height, 2, 4);
  wait_crossings(8);
endtask
