// =============================================================================
// btp_ingress_checker.sv : bound assertions for btp_ingress
// =============================================================================

module btp_ingress_checker
  import btp_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic [      BEAT_W-1:0]                               adc_data,
    input logic                                                  adc_valid,
    input logic                                                  timing_locked,
    input logic [     PHASE_W-1:0]                               timing_phase,
    input logic [NUM_CHANNELS-1:0]                               cfg_mask,
    input logic [NUM_CHANNELS-1:0][PEDESTAL_W-1:0]               cfg_pedestal,
    input logic [NUM_CHANNELS-1:0]                               cfg_phase_sel,
    input logic [NUM_CHANNELS-1:0][   DELAY_W-1:0]               cfg_delay,
    input logic                                                  samples_valid,
    input logic [  BEAT_IDX_W-1:0]                               samples_beat,
    input logic [ CH_PER_BEAT-1:0]                               samples_ch_valid,
    input logic [ CH_PER_BEAT-1:0][    HALVES-1:0][SAMPLE_W-1:0] samples_sample,
    input logic [ CH_PER_BEAT-1:0][    HALVES-1:0]               samples_sat,
    input logic                                                  raw_valid,
    input logic [  BEAT_IDX_W-1:0]                               raw_beat,
    input logic                                                  raw_enabled,
    input logic [      BEAT_W-1:0]                               raw_data
);

  // Cycles from the input register to the sample interface
  localparam int unsigned LAG = ING_PIPE - TIMER_OFFSET;

  typedef logic [CH_PER_BEAT-1:0][HALVES-1:0][SAMPLE_W-1:0] beat_samples_t;
  typedef logic [CH_PER_BEAT-1:0][HALVES-1:0] beat_flags_t;

  // ---------------------------------------------------------------------------
  // Reference input register
  // ---------------------------------------------------------------------------
  logic [BEAT_W-1:0] adc_data_q;
  logic              adc_valid_q;
  logic [   LAG-1:0] reset_history_q;
  logic              settled;

  always_ff @(posedge clk) begin
    adc_data_q      <= adc_data;
    adc_valid_q     <= adc_valid;
    reset_history_q <= {reset_history_q[LAG-2:0], rst_n};
  end

  // Out of reset for the whole pipeline depth
  assign settled = &reset_history_q;

  // ---------------------------------------------------------------------------
  // Expected beat, taken from the register and the configuration
  // ---------------------------------------------------------------------------
  logic                            expect_beat;
  logic          [CH_PER_BEAT-1:0] expect_enable;
  logic          [CH_PER_BEAT-1:0] expect_direct;
  logic          [     BEAT_W-1:0] expect_raw;
  beat_samples_t                   expect_sample;
  beat_flags_t                     expect_sat;

  assign expect_beat = timing_locked && (int'(timing_phase) < BEATS);

  always_comb begin
    int               channel;
    int               index;
    logic [ADC_W-1:0] raw_sample;

    channel       = 0;
    index         = 0;
    raw_sample    = '0;
    expect_enable = '0;
    expect_direct = '0;
    expect_raw    = '0;
    expect_sample = '0;
    expect_sat    = '0;
    if (expect_beat) begin
      for (int pos = 0; pos < CH_PER_BEAT; pos++) begin
        channel            = int'(timing_phase) * CH_PER_BEAT + pos;
        expect_enable[pos] = !cfg_mask[channel];
        expect_direct[pos] = (cfg_delay[channel] == '0);
        if (expect_enable[pos] && adc_valid_q) begin
          expect_raw[pos*CH_BEAT_W+:CH_BEAT_W] = adc_data_q[pos*CH_BEAT_W+:CH_BEAT_W];
        end
        for (int half = 0; half < HALVES; half++) begin
          index                    = pos * SAMPLES_PER_CH + 2 * half + int'(cfg_phase_sel[channel]);
          raw_sample               = adc_valid_q ? adc_data_q[index*ADC_W+:ADC_W] : '0;
          expect_sample[pos][half] = SAMPLE_W'(raw_sample) - SAMPLE_W'(cfg_pedestal[channel]);
          expect_sat[pos][half]    = (raw_sample == ADC_W'(ADC_MAX));
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Valid and beat index
  // ---------------------------------------------------------------------------
  a_known_controls :
  assert property (!$isunknown({samples_valid, samples_ch_valid}));

  a_known_beat :
  assert property (samples_valid |-> !$isunknown(samples_beat));

  a_valid_after_beat_phase :
  assert property (settled |-> (samples_valid == $past(expect_beat, LAG)));

  a_beat_matches_phase :
  assert property (settled && samples_valid |-> (int'(samples_beat) == int'($past(
      timing_phase, LAG
  ))));

  a_beat_in_range :
  assert property (samples_valid |-> (int'(samples_beat) < BEATS));

  a_beat_increments :
  assert property (samples_valid && (samples_beat != '0) |-> $past(
      samples_valid
  ) && (samples_beat == $past(
      samples_beat
  ) + 1'b1));

  // ---------------------------------------------------------------------------
  // Channel enables and masking
  // ---------------------------------------------------------------------------
  a_ch_valid_needs_valid :
  assert property (!samples_valid |-> (samples_ch_valid == '0));

  a_ch_valid_is_mask :
  assert property (settled && samples_valid |-> (samples_ch_valid == $past(expect_enable, LAG)));

  for (genvar pos = 0; pos < CH_PER_BEAT; pos++) begin : g_pos
    a_masked_is_zero :
    assert property (
      !samples_ch_valid[pos] |-> (samples_sample[pos] == '0) && (samples_sat[pos] == '0)
    );

    // A delay of zero returns the beat just conditioned
    a_direct_sample :
    assert property (settled && samples_ch_valid[pos] && $past(
        expect_direct[pos], LAG
    ) |-> (samples_sample[pos] == $past(
        expect_sample[pos], LAG
    )) && (samples_sat[pos] == $past(
        expect_sat[pos], LAG
    )));
  end

  // ---------------------------------------------------------------------------
  // Raw beat
  // ---------------------------------------------------------------------------
  a_raw_known :
  assert property (!$isunknown({raw_valid, raw_enabled}));

  a_raw_valid :
  assert property (raw_valid == expect_beat);

  a_raw_beat :
  assert property (raw_valid |-> (int'(raw_beat) == int'(timing_phase)));

  a_raw_enabled :
  assert property (raw_enabled == (|expect_enable));

  a_raw_data :
  assert property (raw_data == expect_raw);

endmodule

bind btp_ingress btp_ingress_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .adc_data        (adc_data),
    .adc_valid       (adc_valid),
    .timing_locked   (timing.locked),
    .timing_phase    (timing.phase),
    .cfg_mask        (cfg.mask),
    .cfg_pedestal    (cfg.pedestal),
    .cfg_phase_sel   (cfg.phase_sel),
    .cfg_delay       (cfg.delay),
    .samples_valid   (samples.valid),
    .samples_beat    (samples.beat),
    .samples_ch_valid(samples.ch_valid),
    .samples_sample  (samples.sample),
    .samples_sat     (samples.sat),
    .raw_valid       (raw.valid),
    .raw_beat        (raw.beat),
    .raw_enabled     (raw.enabled),
    .raw_data        (raw.data)
);
