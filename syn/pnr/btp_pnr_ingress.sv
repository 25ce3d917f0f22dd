// =============================================================================
// btp_pnr_ingress.sv : flat-port layout wrapper of the ingress
// =============================================================================

module btp_pnr_ingress
  import btp_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [BEAT_W-1:0] adc_data,
    input logic              adc_valid,

    input logic               timing_locked,
    input logic [PHASE_W-1:0] timing_phase,
    input logic [ SLOT_W-1:0] timing_slot,
    input logic               timing_relock,
    input logic               timing_bank,
    input logic [ XING_W-1:0] timing_xing_num,
    input logic               timing_next_locked,
    input logic [PHASE_W-1:0] timing_next_phase,

    input logic [NUM_CHANNELS-1:0]                 cfg_mask,
    input logic [NUM_CHANNELS-1:0]                 cfg_mask_next,
    input logic [NUM_CHANNELS-1:0][PEDESTAL_W-1:0] cfg_pedestal,
    input logic [NUM_CHANNELS-1:0]                 cfg_phase_sel,
    input logic [NUM_CHANNELS-1:0][   DELAY_W-1:0] cfg_delay,

    output logic                                             samples_valid,
    output logic [ BEAT_IDX_W-1:0]                           samples_beat,
    output logic [CH_PER_BEAT-1:0]                           samples_ch_valid,
    output logic [CH_PER_BEAT-1:0][HALVES-1:0][SAMPLE_W-1:0] samples_sample,
    output logic [CH_PER_BEAT-1:0][HALVES-1:0]               samples_sat,

    output logic                  raw_valid,
    output logic [BEAT_IDX_W-1:0] raw_beat,
    output logic                  raw_enabled,
    output logic [    BEAT_W-1:0] raw_data,

    input  logic                   play_arm,
    input  logic                   play_start,
    input  logic                   play_stop,
    input  logic                   play_test_pulse,
    input  logic [TEST_XING_W-1:0] play_last_xing,
    input  logic                   play_loop,
    output logic                   play_running,
    output logic                   play_armed,
    output logic                   play_played,

    input  logic                       test_access_req,
    input  logic                       test_access_write,
    input  logic [TEST_MEM_ADDR_W-1:0] test_access_addr,
    input  logic [     APB_DATA_W-1:0] test_access_wdata,
    output logic                       test_access_ack,
    output logic [     APB_DATA_W-1:0] test_access_rdata
);

  btp_timing_if timing ();
  btp_cfg_if cfg ();
  btp_sample_if samples ();
  btp_raw_if raw ();
  btp_play_if play ();
  btp_mem_if #(
      .ADDR_W(TEST_MEM_ADDR_W),
      .DATA_W(APB_DATA_W)
  ) test_access ();

  // ---------------------------------------------------------------------------
  // Interface fields and ports
  // ---------------------------------------------------------------------------
  assign timing.locked      = timing_locked;
  assign timing.phase       = timing_phase;
  assign timing.slot        = timing_slot;
  assign timing.relock      = timing_relock;
  assign timing.bank        = timing_bank;
  assign timing.xing_num    = timing_xing_num;
  assign timing.next_locked = timing_next_locked;
  assign timing.next_phase  = timing_next_phase;

  assign cfg.mask           = cfg_mask;
  assign cfg.mask_next      = cfg_mask_next;
  assign cfg.pedestal       = cfg_pedestal;
  assign cfg.phase_sel      = cfg_phase_sel;
  assign cfg.delay          = cfg_delay;

  assign samples_valid      = samples.valid;
  assign samples_beat       = samples.beat;
  assign samples_ch_valid   = samples.ch_valid;
  assign samples_sample     = samples.sample;
  assign samples_sat        = samples.sat;

  assign raw_valid          = raw.valid;
  assign raw_beat           = raw.beat;
  assign raw_enabled        = raw.enabled;
  assign raw_data           = raw.data;

  assign play.arm           = play_arm;
  assign play.start         = play_start;
  assign play.stop          = play_stop;
  assign play.test_pulse    = play_test_pulse;
  assign play.last_xing     = play_last_xing;
  assign play.loop          = play_loop;
  assign play_running       = play.running;
  assign play_armed         = play.armed;
  assign play_played        = play.played;

  assign test_access.req    = test_access_req;
  assign test_access.write  = test_access_write;
  assign test_access.addr   = test_access_addr;
  assign test_access.wdata  = test_access_wdata;
  assign test_access_ack    = test_access.ack;
  assign test_access_rdata  = test_access.rdata;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  btp_ingress u_unit (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_data   (adc_data),
      .adc_valid  (adc_valid),
      .timing     (timing.unit),
      .cfg        (cfg.ingress),
      .samples    (samples.source),
      .raw        (raw.source),
      .play       (play.ingress),
      .test_access(test_access.slave)
  );

endmodule
