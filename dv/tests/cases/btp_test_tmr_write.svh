// =============================================================================
// btp_test_tmr_write.svh : register writes in every cycle of the scrub period
// =============================================================================

// Writes five cycles apart, read back at once. Five is prime to the scrub
// period, so after SCRUB_PERIOD writes one of them has met the scrub. The
// read of a channel register takes a wait state, which stands in for the
// idle cycle after it.
task automatic tmr_write_sweep(logic [19:0] addr, logic [31:0] bits, string what);
  bit covered[SCRUB_PERIOD];
  int unsigned hits;
  int unsigned writes;
  logic [31:0] data;

  foreach (covered[i]) covered[i] = 0;
  hits   = 0;
  writes = 0;
  while (hits < SCRUB_PERIOD && writes < 4 * SCRUB_PERIOD) begin
    logic [31:0] value;
    longint unsigned written;
    int unsigned slot;
    value = $urandom & bits;
    apb.write_ok(addr, value);
    written = apb.last_access_cycle;
    slot = int'(written % SCRUB_PERIOD);
    if (!covered[slot]) hits++;
    covered[slot] = 1;
    writes++;
    apb.read_ok(addr, data);
    expect_true(data == value, $sformatf(
                "%s written %h in cycle %0d reads %h", what, value, written, data));
    wait_cycles(1 - int'(btp_ref_pkg::register_wait(addr, 1'b0)));
  end
  expect_true(hits == SCRUB_PERIOD, $sformatf(
              "%s: writes met %0d of %0d cycles of the scrub period", what, hits, SCRUB_PERIOD));
endtask

task automatic test_tmr_write();
  logic [31:0] data;

  setup_channels(1, adc.baseline, 9, 0);
  start_and_warm_up();
  expect_read(REG_TMR_ERR_COUNT, 0, "before the writes");

  // A channel tile register and a global register, the channel masked
  tmr_write_sweep(REG_CH_CFG + 20'(4 * (NUM_CHANNELS - 2)), 32'h00F7_1FFF, "CH_CFG");
  tmr_write_sweep(REG_LANE_CONST0, 32'hFFFF_FFFF, "LANE_CONST0");

  // Copies that took the written value give the scrubs nothing to count
  wait_cycles(2 * SCRUB_PERIOD + 16);
  apb.read_ok(REG_TMR_ERR_COUNT, data);
  expect_true(data == 0, $sformatf("TMR_ERR_COUNT %0d after the writes", data));
endtask
