// =============================================================================
// btp_test_tmr.svh : upset of one MASK0 copy, voter, scrub and error count
// =============================================================================

`ifndef BTP_NETLIST
task automatic test_tmr();
  bit [NUM_CHANNELS-1:0] channels;
  int unsigned height[NUM_CHANNELS];
  logic [31:0] data;
  logic [31:0] mask_value;
  int unsigned bit_index;

  channels = '0;
  channels[1] = 1;
  channels[4] = 1;
  setup_channels(channels, adc.baseline, 9, 0);
  start_and_warm_up();
  apb.read_ok(REG_MASK0, mask_value);
  apb.read_ok(REG_TMR_ERR_COUNT, data);
  expect_true(data == 0, $sformatf("TMR_ERR_COUNT %0d before the upset", data));

  // Flip a bit of one copy: an enabled channel, so a wrong vote would mask it
  bit_index = 4;
  dut.u_control.u_regs.u_mask0.g_copy[1].u_copy.value_q[bit_index] =
      !dut.u_control.u_regs.u_mask0.g_copy[1].u_copy.value_q[bit_index];
  model.note_tmr_upset(cycle);

  // Traffic keeps flowing, checked by the model
  foreach (height[c]) height[c] = channels[c] ? 900 : 0;
  for (int p = 0; p < 4; p++) begin
    queue_pulse_train(height, p, 4);
    apb.read_ok(REG_MASK0, data);
    expect_true(data == mask_value, $sformatf(
                "MASK0 %h after the upset, expected %h", data, mask_value));
    wait_crossings(6);
  end

  // Scrub within one period, counted once
  wait_cycles(SCRUB_PERIOD + 16);
  apb.read_ok(REG_TMR_ERR_COUNT, data);
  expect_true(data == 1, $sformatf("TMR_ERR_COUNT %0d, expected 1", data));
  expect_true(
      dut.u_control.u_regs.u_mask0.g_copy[1].u_copy.value_q[bit_index] ==
              dut.u_control.u_regs.u_mask0.g_copy[0].u_copy.value_q[bit_index],
      "copy 1 not scrubbed");
  wait_cycles(SCRUB_PERIOD + 16);
  apb.read_ok(REG_TMR_ERR_COUNT, data);
  expect_true(data == 1, $sformatf("TMR_ERR_COUNT %0d after a second scrub, expected 1", data));

  // Read clears
  apb.write_ok(REG_TMR_ERR_COUNT, 0);
  apb.read_ok(REG_TMR_ERR_COUNT, data);
  expect_true(data == 0, "TMR_ERR_COUNT not cleared by a write");
endtask
`endif
