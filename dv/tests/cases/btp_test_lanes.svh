// =============================================================================
// btp_test_lanes.svh : lane modes changed at several phases
// =============================================================================

task automatic test_lanes();
  bit [NUM_CHANNELS-1:0] channels;
  int unsigned height[NUM_CHANNELS];
  logic [LANE_MODE_W-1:0] modes[NUM_LANES];

  channels = '0;
  channels[6] = 1;
  channels[NUM_CHANNELS-1] = 1;
  setup_channels(channels, adc.baseline, 9, 0);
  for (int l = 0; l < NUM_LANES; l++)
    apb.write_ok(REG_LANE_CONST0 + 20'(4 * l), 32'hC0DE_0000 + 32'(l));
  start_and_warm_up();
  foreach (height[c]) height[c] = channels[c] ? 800 : 0;

  for (int round = 0; round < 24; round++) begin
    logic [31:0] value;

    // Every lane in every mode over the rounds, written at varying phases
    value = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      modes[l] = LANE_MODE_W'((round + l) % 4);
      if (round >= 12) modes[l] = LANE_MODE_W'($urandom_range(3));
      value[2*l+:2] = modes[l];
    end
    queue_pulse_train(height, round % SAMPLES_PER_CH, 4);
    wait_phase((round * 5) % PHASES);
    apb.write_ok(REG_LANE_MODE, value);
    for (int l = 0; l < NUM_LANES; l++) mon.set_mode(l, modes[l], apb.last_access_cycle);
    wait_crossings(3 + round % 3);
  end
  apb.write_ok(REG_LANE_MODE, 0);
  for (int l = 0; l < NUM_LANES; l++) mon.set_mode(l, 0, apb.last_access_cycle);
  wait_crossings(4);
  expect_true(model.frames_checked > 0, "no framed lane compared");
endtask
