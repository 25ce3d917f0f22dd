// =============================================================================
// btp_test_tmr.svh : copy upsets in two tiles and MASK0, scrub and count
// =============================================================================

`ifndef BTP_NETLIST
`define BTP_CH1_CFG_COPY0 dut.u_control.g_tile[1].u_tile.u_channel.g_copy[0].u_copy.value_q
`define BTP_CH1_CFG_COPY1 dut.u_control.g_tile[1].u_tile.u_channel.g_copy[1].u_copy.value_q
`define BTP_CH4_CFG_COPY0 dut.u_control.g_tile[4].u_tile.u_channel.g_copy[0].u_copy.value_q
`define BTP_CH4_CFG_COPY1 dut.u_control.g_tile[4].u_tile.u_channel.g_copy[1].u_copy.value_q
`define BTP_CH4_COEF_COPY0 dut.u_control.g_tile[4].u_tile.g_bank[0].u_coef.g_copy[0].u_copy.value_q
`define BTP_CH4_COEF_COPY2 dut.u_control.g_tile[4].u_tile.g_bank[0].u_coef.g_copy[2].u_copy.value_q
`define BTP_MASK0_COPY0 dut.u_control.u_regs.u_mask0.g_copy[0].u_copy.value_q
`define BTP_MASK0_COPY1 dut.u_control.u_regs.u_mask0.g_copy[1].u_copy.value_q
`define BTP_MASK0_COPY2 dut.u_control.u_regs.u_mask0.g_copy[2].u_copy.value_q

localparam logic [19:0] TMR_CH1_CFG = REG_CH_CFG + 20'(4 * 1);
localparam logic [19:0] TMR_CH4_CFG = REG_CH_CFG + 20'(4 * 4);
localparam logic [19:0] TMR_CH4_TAP3 = REG_COEF + 20'(32'h20 * 4 + 4 * 3);
localparam int unsigned TMR_PEDESTAL_BIT = 3;
localparam int unsigned TMR_TAP3_BIT = 3 * COEF_W + 7;
localparam int unsigned TMR_ROUNDS = 4;

task automatic test_tmr();
  bit [NUM_CHANNELS-1:0] channels;
  int unsigned height[NUM_CHANNELS];
  logic [31:0] data;
  logic [31:0] mask_value;
  logic [31:0] ch1_value;
  logic [31:0] ch4_value;
  logic [31:0] tap_value;
  int unsigned expected_count;

  channels = '0;
  channels[1] = 1;
  channels[4] = 1;
  setup_channels(channels, adc.baseline, 9, 0);
  start_and_warm_up();
  apb.read_ok(REG_MASK0, mask_value);
  apb.read_ok(TMR_CH1_CFG, ch1_value);
  apb.read_ok(TMR_CH4_CFG, ch4_value);
  apb.read_ok(TMR_CH4_TAP3, tap_value);
  apb.read_ok(REG_TMR_ERR_COUNT, data);
  expect_true(data == 0, $sformatf("TMR_ERR_COUNT %0d before the upsets", data));
  foreach (height[c]) height[c] = channels[c] ? 900 : 0;
  expected_count = 0;

  // Rounds 0 to 2 upset one copy each: a pedestal bit of tile 1, a tap bit of
  // tile 4 and the MASK0 bit of channel 4. Round 3 upsets a pedestal bit of
  // tile 4 and the MASK0 bit of channel 1 in one cycle. Every bit belongs to
  // an enabled channel, so a wrong vote would show in the energies.
  for (int round = 0; round < TMR_ROUNDS; round++) begin
    case (round)
      0: `BTP_CH1_CFG_COPY0[TMR_PEDESTAL_BIT] = !`BTP_CH1_CFG_COPY0[TMR_PEDESTAL_BIT];
      1: `BTP_CH4_COEF_COPY2[TMR_TAP3_BIT] = !`BTP_CH4_COEF_COPY2[TMR_TAP3_BIT];
      2: `BTP_MASK0_COPY1[4] = !`BTP_MASK0_COPY1[4];
      default: begin
        `BTP_CH4_CFG_COPY1[TMR_PEDESTAL_BIT] = !`BTP_CH4_CFG_COPY1[TMR_PEDESTAL_BIT];
        `BTP_MASK0_COPY2[1] = !`BTP_MASK0_COPY2[1];
      end
    endcase

    // The next scrub finds the upsets of the round and counts once
    model.note_tmr_upset(cycle);
    expected_count++;

    // Voted values unchanged, energies checked by the model
    for (int p = 0; p < 4; p++) begin
      queue_pulse_train(height, p, 4);
      apb.read_ok(REG_MASK0, data);
      expect_true(data == mask_value, $sformatf(
                  "round %0d: MASK0 %h, expected %h", round, data, mask_value));
      apb.read_ok(TMR_CH1_CFG, data);
      expect_true(data == ch1_value, $sformatf(
                  "round %0d: CH_CFG of channel 1 %h, expected %h", round, data, ch1_value));
      apb.read_ok(TMR_CH4_CFG, data);
      expect_true(data == ch4_value, $sformatf(
                  "round %0d: CH_CFG of channel 4 %h, expected %h", round, data, ch4_value));
      apb.read_ok(TMR_CH4_TAP3, data);
      expect_true(data == tap_value, $sformatf(
                  "round %0d: tap 3 of channel 4 %h, expected %h", round, data, tap_value));
      wait_crossings(6);
    end

    // Scrubbed within one period
    wait_cycles(SCRUB_PERIOD + 16);
    case (round)
      0:
      expect_true(`BTP_CH1_CFG_COPY0 == `BTP_CH1_CFG_COPY1, "tile 1 channel copy 0 not scrubbed");
      1:
      expect_true(`BTP_CH4_COEF_COPY2 == `BTP_CH4_COEF_COPY0,
                  "tile 4 coefficient copy 2 not scrubbed");
      2: expect_true(`BTP_MASK0_COPY1 == `BTP_MASK0_COPY0, "MASK0 copy 1 not scrubbed");
      default: begin
        expect_true(`BTP_CH4_CFG_COPY1 == `BTP_CH4_CFG_COPY0, "tile 4 channel copy 1 not scrubbed");
        expect_true(`BTP_MASK0_COPY2 == `BTP_MASK0_COPY0, "MASK0 copy 2 not scrubbed");
      end
    endcase
    apb.read_ok(REG_TMR_ERR_COUNT, data);
    expect_true(data == expected_count, $sformatf(
                "round %0d: TMR_ERR_COUNT %0d, expected %0d", round, data, expected_count));
  end

  // A scrub of equal copies counts nothing
  wait_cycles(SCRUB_PERIOD + 16);
  apb.read_ok(REG_TMR_ERR_COUNT, data);
  expect_true(data == expected_count, $sformatf(
              "TMR_ERR_COUNT %0d after a clean scrub, expected %0d", data, expected_count));

  // Any write clears
  apb.write_ok(REG_TMR_ERR_COUNT, 0);
  apb.read_ok(REG_TMR_ERR_COUNT, data);
  expect_true(data == 0, "TMR_ERR_COUNT not cleared by a write");
endtask

`undef BTP_CH1_CFG_COPY0
`undef BTP_CH1_CFG_COPY1
`undef BTP_CH4_CFG_COPY0
`undef BTP_CH4_CFG_COPY1
`undef BTP_CH4_COEF_COPY0
`undef BTP_CH4_COEF_COPY2
`undef BTP_MASK0_COPY0
`undef BTP_MASK0_COPY1
`undef BTP_MASK0_COPY2
`endif
