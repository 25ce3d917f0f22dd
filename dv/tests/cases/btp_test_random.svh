// =============================================================================
// btp_test_random.svh : long random run of configuration, pulses and commands
// =============================================================================

task automatic random_channel(int unsigned c);
  int taps[TAPS];
  set_channel(c, adc.baseline - $urandom_range(30), $urandom_range(1), $urandom_range(MAX_DELAY),
              $urandom_range(12, 5));
  foreach (taps[k]) taps[k] = $urandom_range(300) - 100;
  set_taps($urandom_range(1), c, taps);
endtask

task automatic test_random();
  bit [NUM_CHANNELS-1:0] masked;
  localparam int unsigned CROSSINGS = 3000;
  int unsigned sent;

  for (int c = 0; c < NUM_CHANNELS; c++) begin
    load_lut_linear(c);
    random_channel(c);
  end
  for (int c = 0; c < NUM_CHANNELS; c++) masked[c] = ($urandom_range(4) == 0);
  set_mask(masked);
  start_and_warm_up();

  sent = 0;
  while (sent < CROSSINGS) begin
    int unsigned action;
    btp_xing_data_t x;

    // Noisy crossings with random pulses
    for (int n = 0; n < 8; n++) begin
      x = flat_xing(adc.baseline);
      foreach (x.sample[c, s]) begin
        int value;
        value = adc.baseline + $urandom_range(6) - 3;
        if ($urandom_range(40) == 0) value += $urandom_range(4000);
        if (value > ADC_MAX) value = ADC_MAX;
        x.sample[c][s] = ADC_W'(value);
      end
      adc.queue_crossing(x);
    end

    action = $urandom_range(9);
    case (action)
      0: begin
        masked[$urandom_range(NUM_CHANNELS-1)] ^= 1;
        set_mask(masked);
      end
      1: random_channel($urandom_range(NUM_CHANNELS - 1));
      2: apb.write_ok(REG_BANK_SWAP, 1);
      3: cmd.send(CMD_L1A, 0);
      4: cmd.send(CMD_BCR, 0);
      5: cmd.send_raw(4'($urandom_range(15)), $urandom_range(PHASES - 1));
      6: begin
        logic [31:0] data;
        apb.read_ok(REG_STATUS, data);
        apb.read_ok(REG_MISALIGN_COUNT + 20'(4 * $urandom_range(4)), data);
        apb.write_ok(REG_STATUS, 32'h0000_0700);
      end
      7: begin
        apb.write_ok(REG_LUT + 20'(32'h1000 * $urandom_range(NUM_CHANNELS - 1) + 4 * $urandom_range(
                     LUT_WINDOW_WORDS - 1)), $urandom);
      end
      default: ;
    endcase
    wait_crossings(8);
    sent += 8;
  end
  wait_crossings(8);
  expect_true(model.frames_checked > CROSSINGS / 2, "too few frames compared");
endtask
