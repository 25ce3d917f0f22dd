// =============================================================================
// btp_tb.sv : top-level testbench of btp_top
// =============================================================================

module btp_tb;
  import btp_pkg::*;
  import btp_tb_pkg::*;
  import btp_ref_pkg::*;

  // ---------------------------------------------------------------------------
  // Clock and cycle count
  // ---------------------------------------------------------------------------
  localparam int unsigned CLK_HALF_PS = 1136;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned DRAIN_CYCLES = 100;

  logic            clk = 1'b0;
  longint unsigned cycle = 0;

  // The count moves before the edge, so every process woken by the edge sees
  // the number of the cycle that the edge begins.
  initial begin
    forever begin
      #(CLK_HALF_PS);
      cycle = cycle + 1;
      clk   = 1'b1;
      #(CLK_HALF_PS);
      clk = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // DUT ports
  // ---------------------------------------------------------------------------
  logic                                       rst_n = 1'b0;
  logic                                       presetn = 1'b0;
  logic            [              BEAT_W-1:0] adc_data;
  logic                                       adc_valid;
  logic                                       adc_strobe;
  logic                                       cmd_bcr;
  logic                                       cmd_l1a;
  logic                                       cmd_test_pulse;
  logic                                       cmd_resync;
  logic                                       psel;
  logic                                       penable;
  logic                                       pwrite;
  logic            [                    19:0] paddr;
  logic            [                    31:0] pwdata;
  logic            [                    31:0] prdata;
  logic                                       pready;
  logic                                       pslverr;
  logic            [NUM_LANES*LANE_WIDTH-1:0] lane_data;
  logic                                       frame_start;

  longint unsigned                            adc_xing_count;
  int unsigned                                adc_xing_pos;

  // ---------------------------------------------------------------------------
  // Design and models
  // ---------------------------------------------------------------------------
  btp_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .presetn       (presetn),
      .adc_data      (adc_data),
      .adc_valid     (adc_valid),
      .adc_strobe    (adc_strobe),
      .cmd_bcr       (cmd_bcr),
      .cmd_l1a       (cmd_l1a),
      .cmd_test_pulse(cmd_test_pulse),
      .cmd_resync    (cmd_resync),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .lane_data     (lane_data),
      .frame_start   (frame_start)
  );

  btp_apb_bfm apb (
      .clk    (clk),
      .presetn(presetn),
      .cycle  (cycle),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  btp_adc_bfm adc (
      .clk           (clk),
      .cycle         (cycle),
      .adc_data      (adc_data),
      .adc_valid     (adc_valid),
      .adc_strobe    (adc_strobe),
      .crossings_sent(adc_xing_count),
      .xing_pos      (adc_xing_pos)
  );

  btp_cmd_bfm cmd (
      .clk           (clk),
      .xing_count    (adc_xing_count),
      .xing_pos      (adc_xing_pos),
      .cmd_bcr       (cmd_bcr),
      .cmd_l1a       (cmd_l1a),
      .cmd_test_pulse(cmd_test_pulse),
      .cmd_resync    (cmd_resync)
  );

  btp_lane_monitor mon (
      .clk        (clk),
      .cycle      (cycle),
      .rst_n      (rst_n),
      .presetn    (presetn),
      .frame_start(frame_start),
      .lane_data  (lane_data)
  );

  btp_event_monitor evmon (
      .clk        (clk),
      .cycle      (cycle),
      .rst_n      (rst_n),
      .frame_start(frame_start),
      .lane_data  (lane_data)
  );

  btp_cover cover_points (
      .clk           (clk),
      .rst_n         (rst_n),
      .presetn       (presetn),
      .adc_data      (adc_data),
      .adc_valid     (adc_valid),
      .adc_strobe    (adc_strobe),
      .cmd_bcr       (cmd_bcr),
      .cmd_l1a       (cmd_l1a),
      .cmd_test_pulse(cmd_test_pulse),
      .cmd_resync    (cmd_resync),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .lane_data     (lane_data),
      .frame_start   (frame_start)
  );

  btp_port_recorder recorder (
      .clk           (clk),
      .cycle         (cycle),
      .rst_n         (rst_n),
      .presetn       (presetn),
      .adc_data      (adc_data),
      .adc_valid     (adc_valid),
      .adc_strobe    (adc_strobe),
      .cmd_bcr       (cmd_bcr),
      .cmd_l1a       (cmd_l1a),
      .cmd_test_pulse(cmd_test_pulse),
      .cmd_resync    (cmd_resync),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .lane_data     (lane_data),
      .frame_start   (frame_start)
  );

  btp_ref_model model;

  // ---------------------------------------------------------------------------
  // Testbench errors
  // ---------------------------------------------------------------------------
  string        test_name = "";
  int unsigned  tb_errors = 0;
  longint       max_cycles = 400000;

  function automatic void tb_error(string message);
    tb_errors++;
    $display("ERROR tb: cycle %0d: %s", cycle, message);
  endfunction

  // Every $error, including failed assertions, as counted by the simulator
  function automatic int unsigned assertion_errors();
`ifdef VERILATOR
    return $c("Verilated::threadContextp()->errorCount()");
`else
    return 0;
`endif
  endfunction

  // ---------------------------------------------------------------------------
  // Model stepping at the falling edge
  // ---------------------------------------------------------------------------
  btp_port_sample_t port_sample;
  btp_lane_sample_t lane_sample;

  function automatic void step_model();
    port_sample.rst_n          = rst_n;
    port_sample.presetn        = presetn;
    port_sample.adc_data       = adc_data;
    port_sample.adc_valid      = adc_valid;
    port_sample.adc_strobe     = adc_strobe;
    port_sample.cmd_bcr        = cmd_bcr;
    port_sample.cmd_l1a        = cmd_l1a;
    port_sample.cmd_test_pulse = cmd_test_pulse;
    port_sample.cmd_resync     = cmd_resync;
    port_sample.apb_setup      = psel && !penable;
    port_sample.apb_done       = psel && penable && pready;
    port_sample.apb_write      = pwrite;
    port_sample.apb_addr       = paddr;
    port_sample.apb_wdata      = pwdata;
    port_sample.apb_rdata      = prdata;
    port_sample.apb_slverr     = pslverr;
    lane_sample.frame_start    = frame_start;
    lane_sample.lane_data      = lane_data;
    if (model != null) begin
      model.step(cycle, port_sample);
      void'(model.check_lanes(cycle, lane_sample));
    end
  endfunction

  initial begin
    forever begin
      @(negedge clk);
      step_model();
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (cycle >= longint'(max_cycles)) begin
      $display("TEST FAILED %s: watchdog at cycle %0d", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_crossings(int n);
    repeat (n) @(adc.xing_start);
  endtask

  task automatic core_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic apb_reset(int cycles);
    @(posedge clk);
    presetn <= 1'b0;
    repeat (cycles) @(posedge clk);
    presetn <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Calibration LUT backdoor
  // ---------------------------------------------------------------------------
  // Tests load single entries but the banks hold words of four. Each poke
  // writes a whole word from a copy of the banks kept here, which also takes
  // every completed APB write to the LUT window, to avoid a poke undoing a
  // word written by software.
  localparam int unsigned LUT_BANK_WORDS = (NUM_CHANNELS / LUT_BANKS) << LUT_WORD_ADDR_W;
  localparam int unsigned LUT_WORD_LSB = 2;
  localparam int unsigned LUT_SPARE_LSB = LUT_WORD_LSB + LUT_WORD_ADDR_W;
  localparam int unsigned LUT_CH_LSB = 12;

  // With BTP_ASAP7 each bank is one 2048 x 39 macro tile
  localparam int unsigned LUT_TILE_DEPTH = 2048;

  logic        [LUT_WORD_W-1:0] lut_copy   [LUT_BANKS] [LUT_BANK_WORDS];
  bit                           lut_queued [LUT_BANKS] [LUT_BANK_WORDS];
  int unsigned                  lut_pokes  [LUT_BANKS] [$];
  int unsigned                  lut_pending[LUT_BANKS];

  // APB writes to the LUT window
  always @(posedge clk) begin
    int unsigned channel;
    channel = 32'(paddr[LUT_CH_LSB+:CH_IDX_W]);
    if (psel && penable && pready && !pslverr && pwrite && (paddr[19:18] == 2'b01)
        && (paddr[LUT_CH_LSB-1:LUT_SPARE_LSB] == '0) && (channel < NUM_CHANNELS)) begin
      lut_copy[channel % LUT_BANKS][((channel / LUT_BANKS) << LUT_WORD_ADDR_W)
                                    + 32'(paddr[LUT_WORD_LSB+:LUT_WORD_ADDR_W])] = pwdata;
    end
  end

  for (genvar bank = 0; bank < LUT_BANKS; bank++) begin : g_lut_poke
    initial begin
      lut_pending[bank] = 0;
      forever begin
        wait (lut_pending[bank] != 0);
        while (lut_pokes[bank].size() != 0) begin
          int unsigned word;
          word = lut_pokes[bank].pop_front();
          lut_queued[bank][word] = 0;
`ifdef BTP_ASAP7
          btp_macro_pkg::store(
              $sformatf(
                  "btp_tb.dut.u_peak.g_bank[%0d].u_lut.g_macro.g_row[%0d].g_col[0].g_2048x39.u_macro",
                  bank,
                  word / LUT_TILE_DEPTH
              ),
              word % LUT_TILE_DEPTH,
              btp_macro_pkg::word_t'(lut_copy[bank][word])
          );
`else
          dut.u_peak.g_bank[bank].u_lut.mem[word] = lut_copy[bank][word];
`endif
        end
        lut_pending[bank] = 0;
      end
    end
  end

  // Entries of one word queued together are written once
  function automatic void queue_lut(int unsigned channel, int unsigned entry,
                                    logic [ENERGY_W-1:0] value);
    /* verilator lint_off UNUSEDSIGNAL */
    int unsigned bank;  // indexes the bank queues, only its low bits are read
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned word;
    bank = channel % LUT_BANKS;
    word = ((channel / LUT_BANKS) << LUT_WORD_ADDR_W) + (entry >> LUT_SEL_W);
    lut_copy[bank][word][ENERGY_W*(entry%LUT_WORD_ENTRIES)+:ENERGY_W] = value;
    if (!lut_queued[bank][word]) begin
      lut_queued[bank][word] = 1;
      lut_pokes[bank].push_back(word);
      lut_pending[bank]++;
    end
    if (model != null) model.set_lut(channel, entry, value);
  endfunction

  task automatic flush_lut();
    for (int unsigned bank = 0; bank < LUT_BANKS; bank++) wait (lut_pending[bank] == 0);
`ifdef BTP_ASAP7
    ->btp_macro_pkg::load;
    @(posedge clk);
    if (btp_macro_pkg::images.num() != 0) begin
      foreach (btp_macro_pkg::images[key]) tb_error($sformatf("LUT backdoor: no macro %s", key));
      btp_macro_pkg::images.delete();
    end
`endif
  endtask

  task automatic load_lut(int channel, int entry, logic [ENERGY_W-1:0] value);
    if (channel < 0 || channel >= int'(NUM_CHANNELS) || entry < 0 || entry >= int'(LUT_DEPTH)) begin
      tb_error($sformatf("load_lut(%0d, %0d) is out of range", channel, entry));
      return;
    end
    queue_lut(channel, entry, value);
    flush_lut();
  endtask

  task automatic load_lut_linear(int channel);
    if (channel < 0 || channel >= int'(NUM_CHANNELS)) begin
      tb_error($sformatf("load_lut_linear(%0d) is out of range", channel));
      return;
    end
    for (int entry = 0; entry < int'(LUT_DEPTH); entry++) begin
      queue_lut(channel, entry,
                (entry > int'(ENERGY_SAT)) ? ENERGY_W'(ENERGY_SAT) : ENERGY_W'(entry));
    end
    flush_lut();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  `include "btp_test_list.svh"

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    int unsigned total;
    int unsigned model_errors;
    int unsigned bfm_errors;
    int unsigned sim_errors;

`ifdef VERILATOR
    // Failed assertions are counted and reported with the result, so the run
    // must not stop at the first one.
    if (!$test$plusargs("verilator+error+limit")) begin
      $c("Verilated::threadContextp()->errorLimit(1000);");
    end
`endif
    if ($test$plusargs("list_tests")) begin
      foreach (test_names[index]) $display("TEST_NAME %s", test_names[index]);
      $finish;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      $display("TEST FAILED <none>: no +test=NAME given");
      $fatal(1, "no test");
    end
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    model     = new();
    mon.model = model;
    evmon.model = model;

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n   <= 1'b1;
    presetn <= 1'b1;

    $display("TEST START %s", test_name);
    run_test(test_name);

    repeat (DRAIN_CYCLES) @(posedge clk);
    @(negedge clk);

    model_errors = model.errors;
    bfm_errors   = apb.errors + adc.errors + cmd.errors;
    sim_errors   = assertion_errors();
    if (RAW_PATH_BUILT) evmon.report();
    total        = model_errors + mon.errors + tb_errors + bfm_errors + sim_errors;
    if (RAW_PATH_BUILT) total += evmon.total_errors();
    mon.report();
    $display("ERRORS model=%0d monitor=%0d testbench=%0d bfm=%0d assertions=%0d", model_errors,
             mon.errors, tb_errors, bfm_errors, sim_errors);
    if (mon.latency_count != 0) begin
      $display("STATS frames=%0d energies=%0d latency=%0d..%0d unmeasured=%0d",
               model.frames_checked, model.energies_checked, mon.latency_min, mon.latency_max,
               mon.latency_unmeasured);
    end else begin
      $display("STATS frames=%0d energies=%0d latency=none unmeasured=%0d", model.frames_checked,
               model.energies_checked, mon.latency_unmeasured);
    end
    if (total == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, total);
      $fatal(1, "test failed");
    end
  end

endmodule
