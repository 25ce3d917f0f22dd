// =============================================================================
// btp_test_resync_phases.svh : aligned resync in every phase, APB reset
// =============================================================================

// Lane 0 frames 11 cycles apart with consecutive crossing numbers
function automatic int unsigned check_steady_frames(string what);
  int unsigned count;
  longint unsigned previous_cycle;
  int unsigned previous_number;
  count = 0;
  foreach (mon.frames[i]) begin
    if (mon.frames[i].lane != 0) continue;
    if (count != 0) begin
      expect_true(mon.frames[i].cycle == previous_cycle + PHASES, $sformatf(
                  "%s: frame at cycle %0d, %0d cycles after the previous one",
                  what,
                  mon.frames[i].cycle,
                  mon.frames[i].cycle - previous_cycle
                  ));
      expect_true(int'(mon.frames[i].header[31:20]) == (previous_number + 1) % ORBIT_DEFAULT,
                  $sformatf(
                  "%s: crossing %0d follows crossing %0d",
                  what,
                  mon.frames[i].header[31:20],
                  previous_number
                  ));
    end
    previous_cycle  = mon.frames[i].cycle;
    previous_number = int'(mon.frames[i].header[31:20]);
    count++;
  end
  return count;
endfunction

// APB outputs stay low while presetn is low
task automatic hold_apb_reset_checked(int unsigned cycles);
  repeat (cycles) begin
    @(negedge clk);
    expect_true(!presetn, "presetn released early");
    expect_true(pready === 1'b0 && pslverr === 1'b0 && prdata === '0, $sformatf(
                "cycle %0d of the APB reset: pready %b, pslverr %b, prdata %h",
                cycle,
                pready,
                pslverr,
                prdata
                ));
  end
endtask

task automatic test_resync_phases();
  bit [NUM_CHANNELS-1:0] channels;
  bit [NUM_CHANNELS-1:0] all_masked;
  int unsigned height[NUM_CHANNELS];
  int unsigned frames;
  int unsigned nonzero;
  longint unsigned ticket;
  longint unsigned release_cycle;
  longint unsigned restarts;
  logic [31:0] data;
  bit error;

  channels = '0;
  channels[2] = 1;
  channels[NUM_CHANNELS-3] = 1;
  all_masked = '1;
  setup_channels(channels, adc.baseline, 9, 0);
  mon.keep_frames = 1;
  start_and_warm_up();
  foreach (height[c]) height[c] = channels[c] ? 1100 : 0;

  // Clear counters and error flags
  apb.read_ok(REG_INPUT_ERR_COUNT, data);
  apb.read_ok(REG_CMD_ERR_COUNT, data);
  apb.write_ok(REG_STATUS, 32'h0000_0F00);

  // ---------------------------------------------------------------------------
  // Resync alone in each phase, strobes stay at phase 0
  // ---------------------------------------------------------------------------
  mon.frames.delete();
  for (int unsigned phase = 0; phase < PHASES; phase++) begin
    queue_pulse_train(height, phase % SAMPLES_PER_CH, 2);
    cmd.send(CMD_RESYNC, phase);
    wait_crossings(2);
    apb.read_ok(REG_STATUS, data);
    expect_true(data[1:0] == 2'b01, $sformatf("STATUS %h after a resync in phase %0d", data, phase
                ));
  end
  wait_crossings(LATENCY_CYCLES / PHASES + 3);

  frames = check_steady_frames("resync in every phase");
  expect_true(frames >= 3 * PHASES, $sformatf("%0d frames across the resyncs", frames));
  compare_kept_energies();
  nonzero = 0;
  foreach (mon.frames[i]) begin
    if (mon.frames[i].lane != 0) continue;
    for (int c = 0; c < NUM_CHANNELS; c++) if (mon.frames[i].energy[c] != 0) nonzero++;
  end
  expect_true(nonzero != 0, "no pulse energy in the frames across the resyncs");

  apb.read_ok(REG_INPUT_ERR_COUNT, data);
  expect_true(data == 0, $sformatf("%0d input errors across the resyncs", data));
  apb.read_ok(REG_CMD_ERR_COUNT, data);
  expect_true(data == 0, $sformatf("%0d command errors across the resyncs", data));
  apb.read_ok(REG_STATUS, data);
  expect_true(data[10:9] == 2'b00 && data[1:0] == 2'b01, $sformatf(
              "STATUS %h after the resyncs", data));

  // ---------------------------------------------------------------------------
  // APB reset in the setup phase, then in the access phase of a transfer
  // ---------------------------------------------------------------------------
  mon.frames.delete();
  queue_pulse_train(height, 1, 4);
  restarts = apb.restarts;
  for (int round = 0; round < 2; round++) begin
    wait_cycles(1);
    if (round == 0) apb.post(1'b0, REG_ID, '0, ticket);
    else apb.post(1'b1, REG_BCR_OFFSET, 32'h123, ticket);
    @(posedge clk);
    if (round == 1) @(posedge clk);
    presetn <= 1'b0;
    @(negedge clk);
    expect_true(psel && penable == (round == 1), $sformatf(
                "round %0d: presetn fell with psel %b penable %b", round, psel, penable));
    hold_apb_reset_checked(6);
    @(posedge clk);
    presetn <= 1'b1;
    release_cycle = cycle;

    // Lost transfer started again by the master
    apb.collect(ticket, data, error);
    expect_true(!error, $sformatf("round %0d: restarted transfer gave pslverr", round));
    expect_true(apb.last_access_cycle > release_cycle, $sformatf(
                "round %0d: transfer completed at cycle %0d, presetn rose at %0d",
                round,
                apb.last_access_cycle,
                release_cycle
                ));
    expect_true(apb.restarts == restarts + round + 1, $sformatf(
                "round %0d: %0d transfers restarted", round, apb.restarts - restarts));
    if (round == 0) expect_true(data == 32'h4254_5047, $sformatf("ID read gave %h", data));
    else expect_read(REG_BCR_OFFSET, 32'h123, "after the restarted write");
  end

  // ---------------------------------------------------------------------------
  // Transfer with its setup in the first cycle after presetn rises
  // ---------------------------------------------------------------------------
  @(posedge clk);
  presetn <= 1'b0;
  hold_apb_reset_checked(5);
  apb.post(1'b0, REG_MASK0, '0, ticket);
  @(posedge clk);
  presetn <= 1'b1;
  release_cycle = cycle;
  @(negedge clk);
  expect_true(presetn && psel && !penable, "no setup phase in the first cycle after presetn rose");
  apb.collect(ticket, data, error);
  expect_true(!error && apb.last_access_cycle == release_cycle + 1, $sformatf(
              "read in the first cycle after reset: pslverr %b, access at %0d, release at %0d",
              error,
              apb.last_access_cycle,
              release_cycle
              ));
  expect_true(data == 32'(all_masked), $sformatf("MASK0 %h after the APB reset", data));

  // ---------------------------------------------------------------------------
  // Defaults after the APB reset
  // ---------------------------------------------------------------------------
  if (NUM_CHANNELS > 32) expect_read(REG_MASK1, 32'hFFFF_FFFF);
  expect_read(REG_BCR_OFFSET, 0);
  expect_read(REG_CH_CFG + 20'(4 * (NUM_CHANNELS - 3)), 0);
  apb.read_ok(REG_STATUS, data);
  expect_true(data[1:0] == 2'b01, $sformatf("STATUS %h after the APB resets", data));

  // Trigger path kept running
  frames = check_steady_frames("APB resets");
  expect_true(frames >= 3, $sformatf("%0d frames across the APB resets", frames));
  compare_kept_energies();

  // Energies of later crossings are zero
  wait_crossings(LATENCY_CYCLES / PHASES + 2);
  mon.frames.delete();
  queue_pulse_train(height, 0, 4);
  queue_pulse_train(height, 3, 4);
  wait_crossings(12);
  frames = check_steady_frames("after the APB resets");
  expect_true(frames >= 10, $sformatf("%0d frames after the APB resets", frames));
  foreach (mon.frames[i]) begin
    if (mon.frames[i].lane != 0) continue;
    for (int c = 0; c < NUM_CHANNELS; c++)
    expect_true(mon.frames[i].energy[c] == 0, $sformatf(
                "crossing %0d channel %0d energy %0d after the APB reset",
                mon.frames[i].header[31:20],
                c,
                mon.frames[i].energy[c]
                ));
  end
endtask
