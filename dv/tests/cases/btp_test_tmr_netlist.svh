// =============================================================================
// btp_test_tmr_netlist.svh : TMR copy upsets in the synthesized netlist
// =============================================================================

// The copies are btp_tmr_copy instances in the netlist, so one flop of one copy
// is written directly, by its synthesized name. The channel tiles are kept as
// modules, and the global registers are flattened into control.
`define BTP_MASK0_COPY1_BIT4 \
  dut.u_control.\u_regs.u_mask0 .\g_copy[1].u_copy .\value[4]$_SDFF_PN1_ .Q
`define BTP_MASK0_COPY0_BIT4 \
  dut.u_control.\u_regs.u_mask0 .\g_copy[0].u_copy .\value[4]$_SDFF_PN1_ .Q
`define BTP_COEF4_COPY2_BIT37 \
  dut.u_control.\g_tile[4].u_tile .\g_bank[0].u_coef .\g_copy[2].u_copy .\value[37]$_SDFF_PN0_ .Q
`define BTP_COEF4_COPY0_BIT37 \
  dut.u_control.\g_tile[4].u_tile .\g_bank[0].u_coef .\g_copy[0].u_copy .\value[37]$_SDFF_PN0_ .Q

task automatic test_tmr();
  bit [NUM_CHANNELS-1:0] channels;
  int unsigned height[NUM_CHANNELS];
  logic [31:0] data;
  logic [31:0] mask_value;
  logic [31:0] coef_value;
  longint unsigned upset_cycle;

  channels = '0;
  channels[1] = 1;
  channels[4] = 1;
  setup_channels(channels, adc.baseline, 9, 0);
  mon.keep_frames = 1;
  start_and_warm_up();
  apb.read_ok(REG_MASK0, mask_value);
  apb.read_ok(REG_COEF + 20'(32'h20 * 4 + 4 * 3), coef_value);
  apb.read_ok(REG_TMR_ERR_COUNT, data);
  expect_true(data == 0, $sformatf("TMR_ERR_COUNT %0d before the upsets", data));
  foreach (height[c]) height[c] = channels[c] ? 900 : 0;

  // Mask bit of an enabled channel in copy 1, then bit 7 of tap 3 of channel 4
  // in copy 2. Each is scrubbed and counted before the next.
  for (int upset = 0; upset < 2; upset++) begin
    upset_cycle = cycle;
    if (upset == 0) `BTP_MASK0_COPY1_BIT4 = !`BTP_MASK0_COPY1_BIT4;
    else `BTP_COEF4_COPY2_BIT37 = !`BTP_COEF4_COPY2_BIT37;
    model.note_tmr_upset(cycle);

    // Voted values and energies unchanged, checked by the model
    for (int p = 0; p < 3; p++) begin
      queue_pulse_train(height, p, 4);
      apb.read_ok(REG_MASK0, data);
      expect_true(data == mask_value, $sformatf(
                  "MASK0 %h after upset %0d, expected %h", data, upset, mask_value));
      apb.read_ok(REG_COEF + 20'(32'h20 * 4 + 4 * 3), data);
      expect_true(data == coef_value, $sformatf(
                  "tap 3 of channel 4 %h after upset %0d, expected %h", data, upset, coef_value));
      wait_crossings(6);
    end

    // Copy restored by the next scrub, counted once
    wait_cycles(SCRUB_PERIOD + 16 - int'(cycle - upset_cycle) % SCRUB_PERIOD);
    if (upset == 0) begin
      expect_true(`BTP_MASK0_COPY1_BIT4 == `BTP_MASK0_COPY0_BIT4, "mask copy 1 not scrubbed");
    end else begin
      expect_true(`BTP_COEF4_COPY2_BIT37 == `BTP_COEF4_COPY0_BIT37,
                  "coefficient copy 2 not scrubbed");
    end
    apb.read_ok(REG_TMR_ERR_COUNT, data);
    expect_true(data == 32'(upset + 1), $sformatf(
                "TMR_ERR_COUNT %0d after upset %0d, expected %0d", data, upset, upset + 1));
  end
  compare_kept_energies();
  expect_true(model.frames_checked > 0, "frames were compared");
endtask

`undef BTP_MASK0_COPY1_BIT4
`undef BTP_MASK0_COPY0_BIT4
`undef BTP_COEF4_COPY2_BIT37
`undef BTP_COEF4_COPY0_BIT37
