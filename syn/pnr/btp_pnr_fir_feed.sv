// =============================================================================
// btp_pnr_fir_feed.sv : flat-port layout wrapper of the FIR feed
// =============================================================================

module btp_pnr_fir_feed
  import btp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               timing_locked,
    input logic [PHASE_W-1:0] timing_phase,
    input logic [ SLOT_W-1:0] timing_slot,
    input logic               timing_relock,
    input logic               timing_bank,
    input logic [ XING_W-1:0] timing_xing_num,

    input logic [BANKS-1:0][NUM_CHANNELS-1:0][TAPS-1:0][COEF_W-1:0] cfg_coef,

    input logic                                             samples_valid,
    input logic [ BEAT_IDX_W-1:0]                           samples_beat,
    input logic [CH_PER_BEAT-1:0]                           samples_ch_valid,
    input logic [CH_PER_BEAT-1:0][HALVES-1:0][SAMPLE_W-1:0] samples_sample,
    input logic [CH_PER_BEAT-1:0][HALVES-1:0]               samples_sat,

    output logic [NUM_ENGINES-1:0]                         job_valid,
    output logic [NUM_ENGINES-1:0][TAPS-1:0][SAMPLE_W-1:0] job_sample,
    output logic [NUM_ENGINES-1:0]                         job_sat,
    output logic [NUM_ENGINES-1:0][TAPS-1:0][  COEF_W-1:0] job_coef,

    output logic               result_active,
    output logic [SCHED_W-1:0] result_sched,
    output logic [ SLOT_W-1:0] result_slot,
    output logic               result_next_active,
    output logic [SCHED_W-1:0] result_next_sched
);

  btp_timing_if timing ();
  btp_cfg_if cfg ();
  btp_sample_if samples ();

  // ---------------------------------------------------------------------------
  // Interface fields
  // ---------------------------------------------------------------------------
  assign timing.locked    = timing_locked;
  assign timing.phase     = timing_phase;
  assign timing.slot      = timing_slot;
  assign timing.relock    = timing_relock;
  assign timing.bank      = timing_bank;
  assign timing.xing_num  = timing_xing_num;

  assign cfg.coef         = cfg_coef;

  assign samples.valid    = samples_valid;
  assign samples.beat     = samples_beat;
  assign samples.ch_valid = samples_ch_valid;
  assign samples.sample   = samples_sample;
  assign samples.sat      = samples_sat;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  btp_fir_feed u_unit (
      .clk               (clk),
      .rst_n             (rst_n),
      .timing            (timing.unit),
      .cfg               (cfg.fir),
      .samples           (samples.sink),
      .job_valid         (job_valid),
      .job_sample        (job_sample),
      .job_sat           (job_sat),
      .job_coef          (job_coef),
      .result_active     (result_active),
      .result_sched      (result_sched),
      .result_slot       (result_slot),
      .result_next_active(result_next_active),
      .result_next_sched (result_next_sched)
  );

endmodule
