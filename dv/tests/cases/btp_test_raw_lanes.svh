// =============================================================================
// btp_test_raw_lanes.svh : lane modes changed at every phase while events stream
// =============================================================================

task automatic test_raw_lanes();
  logic [LANE_MODE_W-1:0] modes[NUM_LANES];

  for (int l = 0; l < NUM_LANES; l++)
    apb.write_ok(REG_LANE_CONST0 + 20'(4 * l), 32'h5EED_0000 + 32'(l));
  raw_start(RAW_ALL_CHANNELS);
  set_readout(10, 4);

  for (int round = 0; round < 2 * PHASES + 8; round++) begin
    logic [31:0] value;

    // Keep the stream busy
    if (round % 4 == 0) raw_accept();

    // Every phase once per pass, random modes in the second pass
    value = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      modes[l] = LANE_MODE_W'((round + 2 * l) % 4);
      if (round >= PHASES) modes[l] = LANE_MODE_W'($urandom_range(3));
      value[2*l+:2] = modes[l];
    end
    wait_phase(round % PHASES);
    apb.write_ok(REG_LANE_MODE, value);
    for (int l = 0; l < NUM_LANES; l++) mon.set_mode(l, modes[l], apb.last_access_cycle);
    if (model.raw.trace)
      $display(
          "RAW TRACE: cycle %0d: LANE_MODE %h written, access cycle %0d",
          cycle,
          value,
          apb.last_access_cycle
      );
    // The lane monitor keeps one pending mode per lane, so writes stay two
    // crossings apart.
    wait_crossings(2 + round % 3);
  end
  apb.write_ok(REG_LANE_MODE, 0);
  for (int l = 0; l < NUM_LANES; l++) mon.set_mode(l, 0, apb.last_access_cycle);
  raw_drain();
  expect_all_delivered("lanes");
  expect_true(evmon.events_received > 4, "too few events streamed");
endtask
