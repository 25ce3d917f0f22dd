// =============================================================================
// btp_fir_tb.sv : unit testbench of the FIR array
// =============================================================================

module btp_fir_tb;
  import btp_pkg::*;

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------
  localparam int MAX_XINGS = 1024;
  localparam int MAX_SETS = 64;
  localparam int RESET_CYCLES = 8;
  localparam int FIRST_XING = 20;
  localparam int TAIL_XINGS = 3;
  localparam int MAX_PRINTS = 30;

  // ---------------------------------------------------------------------------
  // Signed copies of the build constants
  // ---------------------------------------------------------------------------
  localparam int XING_CYCLES = int'(PHASES);
  localparam int X_TIMER = int'(TIMER_OFFSET);
  localparam int X_BEAT0 = int'(ING_PIPE);
  localparam int X_SCHED = int'(X_SCHED0);
  localparam int X_RESULT = int'(X_FIR_OUT0);
  localparam int BEAT_COUNT = int'(BEATS);
  localparam int BEAT_CHANNELS = int'(CH_PER_BEAT);
  localparam int CHANNEL_COUNT = int'(NUM_CHANNELS);
  localparam int ENGINE_COUNT = int'(NUM_ENGINES);
  localparam int JOB_COUNT = int'(JOBS);
  localparam int BANK_COUNT = int'(BANKS);
  localparam int TAP_COUNT = int'(TAPS);
  localparam int SLOT_COUNT = int'(SLOTS);

  // ---------------------------------------------------------------------------
  // Vector word fields
  // ---------------------------------------------------------------------------
  localparam int EXP_CARE = 28;
  localparam int EXP_VALID = 27;
  localparam int EXP_SAT = 26;
  localparam int SMP_SAT1 = 28;
  localparam int SMP_SAT0 = 27;
  localparam int SMP_VALID = 26;

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;

  always #1 clk = ~clk;

  btp_timing_if timing ();
  btp_cfg_if cfg ();
  btp_sample_if samples ();
  btp_fir_if results ();

  btp_fir_array dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .timing (timing),
      .cfg    (cfg),
      .samples(samples),
      .results(results)
  );

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------
  logic [31:0] params[4];
  logic [31:0] sample_mem[MAX_XINGS*NUM_CHANNELS];
  logic [31:0] expect_mem[MAX_XINGS*JOBS];
  logic [31:0] xing_mem[MAX_XINGS];
  logic [COEF_W-1:0] coef_mem[MAX_SETS*BANKS*NUM_CHANNELS*TAPS];

  int xings;
  int sets;
  int last_cycle;
  bit loaded = 1'b0;

  initial begin
    string dir;
    if (!$value$plusargs("vectors=%s", dir)) begin
      $display("TEST FAILED fir_unit: no +vectors=DIR");
      $fatal(1);
    end
    $readmemh({dir, "/fir_params.hex"}, params);
    xings = int'(params[0]);
    sets  = int'(params[3]);
    if (params[1] != NUM_CHANNELS || params[2] != NUM_ENGINES) begin
      $display("TEST FAILED fir_unit: vectors for %0d channels and %0d engines", params[1],
               params[2]);
      $fatal(1);
    end
    if (xings <= 0 || xings > MAX_XINGS || sets <= 0 || sets > MAX_SETS) begin
      $display("TEST FAILED fir_unit: %0d crossings and %0d sets out of range", xings, sets);
      $fatal(1);
    end
    $readmemh({dir, "/fir_samples.hex"}, sample_mem, 0, xings * CHANNEL_COUNT - 1);
    $readmemh({dir, "/fir_expect.hex"}, expect_mem, 0, xings * JOB_COUNT - 1);
    $readmemh({dir, "/fir_xing.hex"}, xing_mem, 0, xings - 1);
    $readmemh({dir, "/fir_coef.hex"}, coef_mem, 0,
                sets * BANK_COUNT * CHANNEL_COUNT * TAP_COUNT - 1);
    last_cycle = FIRST_XING + XING_CYCLES * (xings + TAIL_XINGS) + X_RESULT - 1;
    loaded = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // x counts cycles after T(0), and crossing n starts at x = 11n.
  function automatic int clamp_xing(int n);
    return (n < 0) ? 0 : (n >= xings) ? xings - 1 : n;
  endfunction

  task automatic drive(int t);
    int x;
    int n;
    int set;
    int beat_x;
    int beat;
    x = t - FIRST_XING;
    rst_n <= (t >= RESET_CYCLES);

    // Timer, one cycle behind the ports
    timing.relock <= 1'b0;
    if (x >= X_TIMER) begin
      timing.locked <= 1'b1;
      timing.phase  <= PHASE_W'((x - X_TIMER) % XING_CYCLES);
      timing.slot   <= SLOT_W'(((x - X_TIMER) / XING_CYCLES) % SLOT_COUNT);
    end else begin
      timing.locked <= 1'b0;
      timing.phase  <= '0;
      timing.slot   <= '0;
    end

    // The bank of a crossing holds over its schedule cycles 0 to 10
    n = (x >= X_SCHED) ? (x - X_SCHED) / XING_CYCLES : 0;
    timing.bank <= xing_mem[clamp_xing(n)][0];

    // Coefficient sets change at phase 0, only in a bank idle on both sides
    n   = (x >= X_TIMER) ? (x - X_TIMER) / XING_CYCLES : 0;
    set = int'(xing_mem[clamp_xing(n)][31:4]);
    for (int b = 0; b < BANK_COUNT; b++) begin
      for (int c = 0; c < CHANNEL_COUNT; c++) begin
        for (int k = 0; k < TAP_COUNT; k++) begin
          cfg.coef[b][c][k] <= coef_mem[((set*BANK_COUNT+b)*CHANNEL_COUNT+c)*TAP_COUNT+k];
        end
      end
    end

    // Beat k of crossing n at x = 11n + k + 4
    beat_x = x - X_BEAT0;
    samples.valid    <= 1'b0;
    samples.beat     <= '0;
    samples.ch_valid <= '0;
    samples.sample   <= '0;
    samples.sat      <= '0;
    if (beat_x >= 0 && beat_x % XING_CYCLES < BEAT_COUNT) begin
      n    = beat_x / XING_CYCLES;
      beat = beat_x % XING_CYCLES;
      samples.valid <= 1'b1;
      samples.beat  <= BEAT_IDX_W'(beat);
      for (int i = 0; i < BEAT_CHANNELS; i++) begin
        logic [31:0] word;
        word = (n < xings) ? sample_mem[n*CHANNEL_COUNT+beat*BEAT_CHANNELS+i] : '0;
        samples.ch_valid[i]  <= word[SMP_VALID];
        samples.sample[i][0] <= word[SAMPLE_W-1:0];
        samples.sample[i][1] <= word[2*SAMPLE_W-1:SAMPLE_W];
        samples.sat[i][0]    <= word[SMP_SAT0];
        samples.sat[i][1]    <= word[SMP_SAT1];
      end
    end
  endtask

  initial begin
    rst_n            = 1'b0;
    timing.locked    = 1'b0;
    timing.phase     = '0;
    timing.slot      = '0;
    timing.relock    = 1'b0;
    timing.bank      = 1'b0;
    samples.valid    = 1'b0;
    samples.beat     = '0;
    samples.ch_valid = '0;
    samples.sample   = '0;
    samples.sat      = '0;
  end

  always @(posedge clk) begin
    if (loaded) drive(cycle + 1);
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Result checks
  // ---------------------------------------------------------------------------
  int errors = 0;
  int values_checked = 0;
  int sat_checked = 0;
  int skipped_jobs = 0;
  int not_compared = 0;
  int seen[JOBS];

  function automatic void report(string text);
    errors++;
    if (errors <= MAX_PRINTS) $display("ERROR fir_unit cycle %0d: %s", cycle, text);
  endfunction

  task automatic check(int t);
    int r;
    int n;
    int s;
    r = t - FIRST_XING - X_RESULT;
    if (t < RESET_CYCLES + 2) return;

    // Idle outside the result cycles of the processed crossings
    if (r < 0) begin
      if (results.active !== 1'b0) report($sformatf("active %b outside results", results.active));
      if (results.valid !== '0) report($sformatf("valid %b outside results", results.valid));
      return;
    end

    n = r / XING_CYCLES;
    s = r % XING_CYCLES;
    if (s == 0) seen = '{default: 0};
    if (results.active !== 1'b1) report($sformatf("crossing %0d cycle %0d: active low", n, s));
    if (results.sched !== SCHED_W'(s)) begin
      report($sformatf("crossing %0d: sched %0d, expected %0d", n, results.sched, s));
    end
    if (results.slot !== SLOT_W'(n % SLOT_COUNT)) begin
      report($sformatf("crossing %0d: slot %0d, expected %0d", n, results.slot, n % SLOT_COUNT));
    end

    for (int e = 0; e < ENGINE_COUNT; e++) begin
      int job;
      logic [31:0] expected;
      job = s * ENGINE_COUNT + e;
      expected = (n < xings && job < JOB_COUNT) ? expect_mem[n*JOB_COUNT+job] : '0;
      if (results.valid[e] !== expected[EXP_VALID]) begin
        report($sformatf(
               "crossing %0d job %0d engine %0d: valid %b, expected %b",
               n,
               job,
               e,
               results.valid[e],
               expected[EXP_VALID]
               ));
        continue;
      end
      if (!expected[EXP_VALID]) begin
        if (job < JOB_COUNT) skipped_jobs++;
        continue;
      end
      seen[job]++;

      // Windows that still hold samples from before the run
      if (!expected[EXP_CARE]) begin
        not_compared++;
        continue;
      end

      values_checked++;
      if (expected[EXP_SAT]) sat_checked++;
      if (results.value[e] !== expected[FIR_W-1:0] || results.sat[e] !== expected[EXP_SAT]) begin
        report($sformatf(
               "crossing %0d job %0d (channel %0d output 2n+%0d): value %0d sat %b, expected %0d sat %b",
               n,
               job,
               job / 2,
               job % 2,
               $signed(
                   results.value[e]
               ),
               results.sat[e],
               $signed(
                   expected[FIR_W-1:0]
               ),
               expected[EXP_SAT]
               ));
      end
    end

    // Every enabled job once per crossing
    if (s == XING_CYCLES - 1 && n < xings) begin
      for (int j = 0; j < JOB_COUNT; j++) begin
        if (seen[j] != int'(expect_mem[n*JOB_COUNT+j][EXP_VALID])) begin
          report($sformatf("crossing %0d job %0d seen %0d times", n, j, seen[j]));
        end
      end
    end
  endtask

  always @(negedge clk) begin
    if (loaded) begin
      check(cycle);
      if (cycle == last_cycle) begin
        $display(
            "fir_unit: %0d crossings, %0d values compared (%0d saturated), %0d masked jobs, %0d early results not compared",
            xings, values_checked, sat_checked, skipped_jobs, not_compared);
        if (values_checked == 0 || sat_checked == 0 || skipped_jobs == 0) begin
          report("vectors exercised nothing");
        end
        if (errors == 0) begin
          $display("TEST PASSED fir_unit");
          $finish;
        end else begin
          $display("TEST FAILED fir_unit: %0d errors", errors);
          $fatal(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle watchdog
  // ---------------------------------------------------------------------------
  int max_cycles = 100000;

  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
  end

  always @(posedge clk) begin
    if (cycle >= max_cycles) begin
      $display("TEST FAILED fir_unit: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

endmodule
