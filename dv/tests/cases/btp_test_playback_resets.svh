// =============================================================================
// btp_test_playback_resets.svh : core and APB resets during playback and events
// =============================================================================

// Reset low for `cycles` cycles, with an APB transfer whose setup phase is in
// the first cycle after the reset rises. The transfer is queued at the falling
// edge before the last rising edge of the reset, so the driver takes it at the
// edge where the reset goes high.
task automatic play_reset_then_access(bit core, int unsigned cycles, bit write, logic [19:0] addr,
                                      logic [31:0] wdata, output logic [31:0] rdata,
                                      output bit error, output longint unsigned rise);
  @(posedge clk);
  if (core) rst_n <= 1'b0;
  else presetn <= 1'b0;
  repeat (cycles - 1) @(posedge clk);
  @(negedge clk);
  rise = cycle + 1;
  fork
    begin
      @(posedge clk);
      if (core) rst_n <= 1'b1;
      else presetn <= 1'b1;
    end
    apb.transfer(write, addr, wdata, rdata, error);
  join
  expect_true(apb.last_access_cycle >= rise + 1, "transfer after the reset completed too early");
endtask

// Checks the setup cycle seen at the ports against the cycle the reset rose
longint unsigned play_setup_cycle = 0;

always @(negedge clk) begin
  if (psel && !penable) play_setup_cycle = cycle;
end

task automatic play_event_in_flight(output btp_raw_model_pkg::btp_raw_event e);
  raw_accept();
  e = model.raw.events[$];
  while (!e.header_seen) wait_cycles(1);
  wait_cycles(PHASES + 3);
  expect_true(!e.last_seen, "event finished before the reset");
endtask

task automatic test_playback_resets();
  btp_xing_data_t memory[$];
  btp_raw_model_pkg::btp_raw_event e;
  bit [NUM_CHANNELS-1:0] channels;
  logic [31:0] data;
  bit error;
  longint unsigned rise;
  longint unsigned mark;

  channels = '1;
  channels[1] = 0;
  setup_channels(channels, adc.baseline, 9, 0);
  mon.keep_frames = 1;
  for (int x = 0; x < 8; x++) memory.push_back(play_random_xing());
  play_add_pulse(memory, 2, 1, 2000, 0);
  foreach (memory[x]) play_load(x, memory[x]);
  raw_feed_start();
  start_and_warm_up();
  set_readout(1, NSAMPLES_MAX);

  // Core reset in a loop run with an event streaming, test-memory read right after
  play_config(8, 1);
  apb.write_ok(PLAY_CMD, PLAY_START | PLAY_ARM);
  wait_crossings(3);
  play_event_in_flight(e);
  play_reset_then_access(1, 6, 0, play_word_addr(2, 0, 7), 32'h0, data, error, rise);
  expect_true(play_setup_cycle == rise, $sformatf(
              "setup in cycle %0d, core reset rose in %0d", play_setup_cycle, rise));
  expect_true(!error && data === play_image[2][0][7*32+:32], $sformatf(
              "test-memory read right after the core reset: %h, pslverr %b", data, error));
  play_expect_status(0, 0, "after the core reset");
  expect_read(PLAY_CFG, 32'h0000_0107, "kept through the core reset");
  mark = cycle;
  raw_drain();
  expect_true(!e.last_seen, "event finished across the core reset");
  wait_crossings(WARMUP_XINGS + 4);
  expect_true(play_count_frames(mark, cycle, 1) == 0, "frames played after the core reset");

  // Test memory refused while the core is in reset
  fork
    core_reset(30);
    begin
      wait_cycles(4);
      apb.read(play_word_addr(4, 0, 1), data, error);
      expect_true(error, "test-memory read during the core reset completed");
      apb.write(play_word_addr(4, 0, 1), ~play_image[4][0][63:32], error);
      expect_true(error, "test-memory write during the core reset completed");
    end
  join
  wait_crossings(WARMUP_XINGS + 2);
  play_read_back(4, 1);

  // Core reset between START and the first played crossing
  play_config(2, 0);
  wait_crossings(1);
  wait_phase(2);
  apb.write_ok(PLAY_CMD, PLAY_START);
  play_reset_then_access(1, 3, 1, play_word_addr(0, 0, 0), play_image[0][0][31:0], data, error,
                         rise);
  expect_true(play_setup_cycle == rise, "setup not in the first cycle after the core reset");
  expect_true(!error, "test-memory write right after the core reset refused");
  mark = cycle;
  wait_crossings(6);
  expect_true(play_count_frames(mark, cycle, 1) == 0, "START survived the core reset");
  wait_crossings(WARMUP_XINGS);

  // Crossing numbers restart at every core reset, so only the frames from here
  // on are compared by number at the end.
  mon.frames.delete();

  // APB reset in a loop run with an event streaming: the run and ARM survive,
  // and a test-memory write right after the reset is refused
  play_config(5, 1);
  apb.write_ok(PLAY_CMD, PLAY_START | PLAY_ARM);
  wait_crossings(3);
  play_event_in_flight(e);
  mark = cycle;
  play_reset_then_access(0, 6, 1, play_word_addr(3, 0, 2), ~play_image[3][0][2*32+:32], data,
                         error, rise);
  expect_true(play_setup_cycle == rise, $sformatf(
              "setup in cycle %0d, APB reset rose in %0d", play_setup_cycle, rise));
  expect_true(error, "test-memory write during a run after the APB reset completed");
  play_expect_status(1, 1, "after the APB reset in a run");
  expect_read(PLAY_CFG, 32'h0, "after the APB reset");
  raw_drain();
  expect_true(e.last_seen, "event lost in the APB reset");
  wait_crossings(12);
  expect_true(play_count_frames(mark, cycle, 0) == 0, "crossing not played after the APB reset");
  apb.write_ok(PLAY_CMD, PLAY_STOP);
  play_wait_idle(3);
  play_read_back(3, 1);

  // APB reset in a once run: the run keeps its length
  setup_channels(channels, adc.baseline, 9, 0);
  wait_crossings(WARMUP_XINGS);
  play_config(6, 0);
  wait_phase(4);
  mark = cycle;
  apb.write_ok(PLAY_CMD, PLAY_START);
  wait_crossings(2);
  play_reset_then_access(0, 4, 0, REG_STATUS, 32'h0, data, error, rise);
  expect_true(play_setup_cycle == rise, "setup not in the first cycle after the APB reset");
  expect_true(!error && data[PLAY_ST_RUNNING], $sformatf(
              "STATUS %h right after the APB reset in a run", data));
  wait_crossings(8);
  wait_cycles(X_FRAME_BEAT0);
  expect_true(play_count_frames(mark, cycle, 1) == 6, $sformatf(
              "once run of 6 across the APB reset played %0d", play_count_frames(mark, cycle, 1)));
  play_expect_status(0, 0, "after the once run");

  // APB reset between START and the first played crossing: the run starts
  // with the settings of the START write
  setup_channels(channels, adc.baseline, 9, 0);
  wait_crossings(WARMUP_XINGS);
  play_config(3, 0);
  wait_crossings(1);
  wait_phase(1);
  mark = cycle;
  apb.write_ok(PLAY_CMD, PLAY_START);
  play_reset_then_access(0, 3, 0, PLAY_CFG, 32'h0, data, error, rise);
  expect_true(!error && data == 0, $sformatf("PLAYBACK_CFG %h after the APB reset", data));
  wait_crossings(6);
  wait_cycles(X_FRAME_BEAT0);
  expect_true(play_count_frames(mark, cycle, 1) == 3, $sformatf(
              "run of 3 started before an APB reset played %0d", play_count_frames(mark, cycle, 1)
              ));

  // Test pulse starts a run again once configured
  setup_channels(channels, adc.baseline, 9, 0);
  play_config(3, 0);
  apb.write_ok(PLAY_CMD, PLAY_ARM);
  wait_crossings(WARMUP_XINGS);
  mark = cycle;
  cmd.send(CMD_TEST_PULSE, 0);
  wait_crossings(5);
  wait_cycles(X_FRAME_BEAT0);
  expect_true(play_count_frames(mark, cycle, 1) == 3, "pulse run after the resets");
  compare_kept_energies();
endtask
