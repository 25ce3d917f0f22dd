// =============================================================================
// btp_fir_formal.sv : formal harness of the FIR array
// =============================================================================

module btp_fir_formal
  import btp_pkg::*;
(
    input logic                                                               clk,
    input logic                                                               lock_in,
    input logic                                                               relock_in,
    input logic                                                               bank_in,
    input logic [CH_PER_BEAT-1:0]                                             ch_valid_in,
    input logic [CH_PER_BEAT-1:0][      HALVES-1:0][SAMPLE_W-1:0]             sample_in,
    input logic [CH_PER_BEAT-1:0][      HALVES-1:0]                           sat_in,
    input logic [      BANKS-1:0][NUM_CHANNELS-1:0][    TAPS-1:0][COEF_W-1:0] coef_in
);

  localparam int unsigned LAST_SCHED = SCHED_CYCLES - 1;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);
  localparam int unsigned INGRESS_STAGES = 3;
  localparam int unsigned COUNT_W = 2;

  // ---------------------------------------------------------------------------
  // Reset and timer
  // ---------------------------------------------------------------------------
  logic               rst_n = 1'b0;
  logic               locked_q = 1'b0;
  logic               locked;
  logic [PHASE_W-1:0] phase_q = '0;
  logic [PHASE_W-1:0] phase;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // The timer locks once and then re-locks to phase 0 from any phase
  assign locked = locked_q || lock_in;
  assign phase  = (!locked_q || relock_in) ? '0 : phase_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      phase_q  <= '0;
    end else begin
      locked_q <= locked;
      if (locked) begin
        phase_q <= (phase == LAST_PHASE) ? '0 : phase + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ingress beat timing
  // ---------------------------------------------------------------------------
  // Beat b leaves the ingress three cycles after timer phase b, whatever the
  // timer does in between. The enables and samples of a beat are free.
  logic [INGRESS_STAGES-1:0]                 beat_valid_q;
  logic [INGRESS_STAGES-1:0][BEAT_IDX_W-1:0] beat_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_q <= '0;
      beat_index_q <= '0;
    end else begin
      beat_valid_q <= {beat_valid_q[INGRESS_STAGES-2:0], locked && (phase < PHASE_W'(BEATS))};
      beat_index_q <= {beat_index_q[INGRESS_STAGES-2:0], phase[BEAT_IDX_W-1:0]};
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  btp_timing_if timing ();
  btp_cfg_if cfg ();
  btp_sample_if samples ();
  btp_fir_if results ();

  assign timing.locked   = locked;
  assign timing.phase    = phase;
  assign timing.slot     = '0;
  assign timing.relock   = 1'b0;
  assign timing.bank     = bank_in;
  assign timing.xing_num = '0;

  assign cfg.mask        = '0;
  assign cfg.pedestal    = '0;
  assign cfg.phase_sel   = '0;
  assign cfg.delay       = '0;
  assign cfg.scale       = '0;
  assign cfg.coef        = coef_in;
  assign cfg.lane_mode   = '0;
  assign cfg.lane_const  = '0;

  // Masked channels carry zero samples, as the ingress sends them
  always_comb begin
    samples.valid    = beat_valid_q[INGRESS_STAGES-1];
    samples.beat     = beat_index_q[INGRESS_STAGES-1];
    samples.ch_valid = ch_valid_in;
    for (int position = 0; position < CH_PER_BEAT; position++) begin
      samples.sample[position] = ch_valid_in[position] ? sample_in[position] : '0;
      samples.sat[position]    = ch_valid_in[position] ? sat_in[position] : '0;
    end
  end

  btp_fir_array dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .timing (timing),
      .cfg    (cfg),
      .samples(samples),
      .results(results)
  );

  // ---------------------------------------------------------------------------
  // Reference enables and schedule
  // ---------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0] enabled_q;
  logic                    prev_locked_q;
  logic [     PHASE_W-1:0] prev_phase_q;
  logic                    phase_steps;
  logic                    ref_active;
  logic [     SCHED_W-1:0] ref_sched;
  logic                    ref_active_q;
  logic [     SCHED_W-1:0] ref_sched_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled_q <= '0;
    end else if (samples.valid) begin
      for (int beat = 0; beat < BEATS; beat++) begin
        if (samples.beat == BEAT_IDX_W'(beat)) begin
          enabled_q[beat*CH_PER_BEAT+:CH_PER_BEAT] <= samples.ch_valid;
        end
      end
    end
  end

  assign phase_steps = locked && prev_locked_q &&
      (phase == ((prev_phase_q == LAST_PHASE) ? '0 : prev_phase_q + 1'b1));

  always_comb begin
    ref_active = 1'b0;
    ref_sched  = '0;
    if (locked && (phase == PHASE_W'(SCHED_PHASE0))) begin
      ref_active = 1'b1;
    end else if (ref_active_q && (ref_sched_q < SCHED_W'(LAST_SCHED)) && phase_steps) begin
      ref_active = 1'b1;
      ref_sched  = ref_sched_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_locked_q <= 1'b0;
      prev_phase_q  <= '0;
      ref_active_q  <= 1'b0;
      ref_sched_q   <= '0;
    end else begin
      prev_locked_q <= locked;
      prev_phase_q  <= phase;
      ref_active_q  <= ref_active;
      ref_sched_q   <= ref_sched;
    end
  end

  // ---------------------------------------------------------------------------
  // Jobs issued per schedule
  // ---------------------------------------------------------------------------
  logic [NUM_ENGINES-1:0]              job_valid;
  logic [       JOBS-1:0][COUNT_W-1:0] issued_q;
  logic [       JOBS-1:0][COUNT_W-1:0] issued;
  logic                                served_once;
  logic [NUM_ENGINES-1:0]              ref_job_valid;

  assign job_valid = dut.job_valid;

  always_comb begin
    for (int job = 0; job < JOBS; job++) begin
      issued[job] = (ref_active && (ref_sched == '0)) ? '0 : issued_q[job];
    end
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      ref_job_valid[engine] = 1'b0;
      for (int sched = 0; sched < SCHED_CYCLES; sched++) begin
        if (ref_active && (ref_sched == SCHED_W'(sched)) && (NUM_ENGINES * sched + engine < JOBS)) begin
          ref_job_valid[engine] = enabled_q[(NUM_ENGINES*sched+engine)/HALVES];
          if (job_valid[engine] && (issued[NUM_ENGINES*sched+engine] != '1)) begin
            issued[NUM_ENGINES*sched+engine] = issued[NUM_ENGINES*sched+engine] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    served_once = 1'b1;
    for (int job = 0; job < JOBS; job++) begin
      if (issued[job] != COUNT_W'(enabled_q[job/HALVES])) begin
        served_once = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else begin
      issued_q <= issued;
    end
  end

  // Result tags follow the reference schedule through the engine pipeline
  logic [FIR_PIPE-1:0]                  tag_active_q;
  logic [FIR_PIPE-1:0][    SCHED_W-1:0] tag_sched_q;
  logic [FIR_PIPE-1:0][NUM_ENGINES-1:0] tag_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_active_q <= '0;
      tag_sched_q  <= '0;
      tag_valid_q  <= '0;
    end else begin
      tag_active_q <= {tag_active_q[FIR_PIPE-2:0], ref_active};
      tag_sched_q  <= {tag_sched_q[FIR_PIPE-2:0], ref_sched};
      tag_valid_q  <= {tag_valid_q[FIR_PIPE-2:0], ref_job_valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Operand isolation
  // ---------------------------------------------------------------------------
  logic operands_isolated;

  always_comb begin
    operands_isolated = 1'b1;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (!job_valid[engine] && ((dut.job_sample[engine] != '0) ||
                                 (dut.job_coef[engine] != '0) || dut.job_sat[engine])) begin
        operands_isolated = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef BTP_FORMAL_SERVED
      a_jobs_of_enabled : assert (job_valid == ref_job_valid);
      a_served_once : assert (!(ref_active && (ref_sched == SCHED_W'(LAST_SCHED))) || served_once);
      a_results_valid : assert (results.valid == tag_valid_q[FIR_PIPE-1]);
      a_results_tag :
      assert ((results.active == tag_active_q[FIR_PIPE-1]) &&
                              (!results.active || (results.sched == tag_sched_q[FIR_PIPE-1])));
`endif
`ifdef BTP_FORMAL_ISOLATION
      a_masked_operands_zero : assert (operands_isolated);
`endif
    end
  end

endmodule
