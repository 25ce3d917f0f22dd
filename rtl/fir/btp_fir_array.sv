// =============================================================================
// btp_fir_array.sv : FIR feed and engines
// =============================================================================

module btp_fir_array (
    input logic              clk,
    input logic              rst_n,
          btp_timing_if.unit timing,
          btp_cfg_if.fir     cfg,
          btp_sample_if.sink samples,
          btp_fir_if.source  results
);
  import btp_pkg::*;

  // ---------------------------------------------------------------------------
  // Windows, schedule and job selection
  // ---------------------------------------------------------------------------
  logic [NUM_ENGINES-1:0]                         job_valid;
  logic [NUM_ENGINES-1:0][TAPS-1:0][SAMPLE_W-1:0] job_sample;
  logic [NUM_ENGINES-1:0]                         job_sat;
  logic [NUM_ENGINES-1:0][TAPS-1:0][  COEF_W-1:0] job_coef;

  btp_fir_feed u_feed (
      .clk               (clk),
      .rst_n             (rst_n),
      .timing            (timing),
      .cfg               (cfg),
      .samples           (samples),
      .job_valid         (job_valid),
      .job_sample        (job_sample),
      .job_sat           (job_sat),
      .job_coef          (job_coef),
      .result_active     (results.active),
      .result_sched      (results.sched),
      .result_slot       (results.slot),
      .result_next_active(results.next_active),
      .result_next_sched (results.next_sched)
  );

  // ---------------------------------------------------------------------------
  // Engines
  // ---------------------------------------------------------------------------
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    btp_fir_engine u_engine (
        .clk         (clk),
        .rst_n       (rst_n),
        .issue_valid (job_valid[engine]),
        .issue_sample(job_sample[engine]),
        .issue_sat   (job_sat[engine]),
        .issue_coef  (job_coef[engine]),
        .result_valid(results.valid[engine]),
        .result_value(results.value[engine]),
        .result_sat  (results.sat[engine])
    );
  end

endmodule
