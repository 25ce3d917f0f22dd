// =============================================================================
// btp_test_power.svh : activity run for the masked-power ratio
// =============================================================================

// +power_mask=NAME selects the mask of the run: enabled (the default, no
// channel masked), masked (every channel from NUM_CHANNELS / 4 up) or
// scattered (all but every fourth channel). Input, accepts and APB traffic are
// the same in every run, so the activity files differ only by the mask. With
// +record=FILE the port trace marks the window for the replay on the netlist.
localparam int unsigned POWER_WINDOW_XINGS = 220;
localparam int unsigned POWER_ENABLED      = NUM_CHANNELS / 4;
localparam int unsigned POWER_GROUP        = 4;
localparam int unsigned POWER_ACCEPT_GAP   = 60;
localparam int unsigned POWER_SWAP_XING    = 110;
localparam int unsigned POWER_READS        = 4;

// Accept crossings inside the window, exponential gaps with a fixed seed
function automatic void power_accept_plan(output int unsigned at[$]);
  int unsigned next;
  at.delete();
  void'($urandom(11));
  next = 0;
  forever begin
    real u;
    int unsigned gap;
    u   = real'($urandom_range(1_000_000, 1)) / 1_000_000.0;
    gap = int'(-real'(POWER_ACCEPT_GAP) * $ln(u));
    if (gap < 1) gap = 1;
    next += gap;
    if (next + 2 >= POWER_WINDOW_XINGS) break;
    at.push_back(next);
  end
  // At least three accepts, whatever the draw gave
  while (at.size() < 3) at.push_back(at.size() == 0 ? 20 : at[at.size()-1] + 30);
endfunction

task automatic test_power();
  bit [NUM_CHANNELS-1:0] masked;
  string                 pattern;
  string                 vcd_file;
  bit                    dumping;
  int                    taps_a[TAPS];
  int                    taps_b[TAPS];
  int unsigned           accepts[$];
  logic [31:0]           data;

  // Channels, both coefficient banks
  shaping_taps(0, taps_a);
  shaping_taps(2, taps_b);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    load_lut_linear(c);
    set_channel(c, adc.baseline - 10, 0, 0, 6);
    set_taps(0, c, taps_a);
    set_taps(1, c, taps_b);
  end
  // Channel mask
  masked = '0;
  if (!$value$plusargs("power_mask=%s", pattern)) pattern = "enabled";
  case (pattern)
    "enabled": ;
    "masked": begin
      for (int c = POWER_ENABLED; c < NUM_CHANNELS; c++) masked[c] = 1'b1;
    end
    "scattered": begin
      for (int c = 0; c < NUM_CHANNELS; c++) masked[c] = (c % POWER_GROUP) != 0;
    end
    default: tb_error($sformatf("unknown +power_mask=%s", pattern));
  endcase
  set_mask(masked);
  set_readout(LOOKBACK_MAX / 2, NSAMPLES_MAX);
  power_accept_plan(accepts);
  max_cycles = longint'(cycle) + longint'(POWER_WINDOW_XINGS + 600) * PHASES + 100000;
  start_and_warm_up();

  // Noisy input with pulses, the same in both runs
  void'($urandom(7));
  for (int n = 0; n < POWER_WINDOW_XINGS + 12; n++) begin
    btp_xing_data_t x;
    x = flat_xing(adc.baseline);
    foreach (x.sample[c, s]) begin
      int value;
      value = adc.baseline + $urandom_range(4) - 2;
      if ((n % 6) == (c % 6) && s == 2) value += 200 + $urandom_range(1500);
      x.sample[c][s] = ADC_W'(value);
    end
    adc.queue_crossing(x);
  end
  wait_crossings(4);

  recorder.set_window(1'b1);
  dumping = $value$plusargs("vcd=%s", vcd_file);
  if (dumping) begin
`ifdef BTP_TRACE
    $dumpfile(vcd_file);
    $dumpvars(0, dut);
`else
    tb_error("+vcd needs a trace build (make power)");
`endif
  end

  // Window: accepts, one bank swap and a few register reads
  fork
    wait_crossings(POWER_WINDOW_XINGS);
    begin
      int unsigned now;
      now = 0;
      foreach (accepts[i]) begin
        wait_crossings(accepts[i] - now);
        now = accepts[i];
        raw_accept();
      end
    end
    begin
      wait_crossings(POWER_SWAP_XING);
      apb.write_ok(REG_BANK_SWAP, 1);
    end
    begin
      for (int i = 0; i < int'(POWER_READS); i++) begin
        wait_crossings(POWER_WINDOW_XINGS / (POWER_READS + 1));
        apb.read_ok(REG_STATUS, data);
      end
    end
  join

`ifdef BTP_TRACE
  if (dumping) $dumpoff;
`endif
  recorder.set_window(1'b0);

  raw_drain();
  $display("POWER window %0d crossings, %0d accepts, mask %s, %0d masked channels (%h)",
           POWER_WINDOW_XINGS, accepts.size(), pattern, $countones(masked), masked);
  expect_true(model.raw.events_accepted == accepts.size(), "accepts lost");
  expect_true(evmon.events_received == accepts.size(), "events not delivered whole");
  expect_true(model.frames_checked > POWER_WINDOW_XINGS, "frames were compared");
  expect_true(model.energies_checked > 0, "energies were compared");
endtask
