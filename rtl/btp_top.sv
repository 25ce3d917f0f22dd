// =============================================================================
// btp_top.sv : Bariloche-TPG top level
// =============================================================================

module btp_top
  import btp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic presetn,

    // ---------------------------------------------------------------------------
    // ADC receivers
    // ---------------------------------------------------------------------------
    input logic [BEAT_W-1:0] adc_data,
    input logic              adc_valid,
    input logic              adc_strobe,

    // ---------------------------------------------------------------------------
    // Timing commands
    // ---------------------------------------------------------------------------
    input logic cmd_bcr,
    input logic cmd_l1a,
    input logic cmd_test_pulse,
    input logic cmd_resync,

    // ---------------------------------------------------------------------------
    // APB
    // ---------------------------------------------------------------------------
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // ---------------------------------------------------------------------------
    // Output lanes
    // ---------------------------------------------------------------------------
    output logic [NUM_LANES*LANE_WIDTH-1:0] lane_data,
    output logic                            frame_start
);

  // ---------------------------------------------------------------------------
  // Unit interfaces
  // ---------------------------------------------------------------------------
  btp_timing_if timing ();
  btp_cfg_if cfg ();
  btp_sample_if samples ();
  btp_fir_if results ();
  btp_energy_if energies ();
  btp_frame_if frame ();
  btp_raw_if raw ();
  btp_hist_if hist ();
  btp_slot_if slots ();
  btp_raw_ctrl_if raw_ctrl ();
  btp_play_if play ();

  btp_mem_if #(
      .ADDR_W(LUT_MEM_ADDR_W),
      .DATA_W(LUT_WORD_W)
  ) lut_access ();

  btp_mem_if #(
      .ADDR_W(RAW_MEM_ADDR_W),
      .DATA_W(APB_DATA_W)
  ) raw_access ();

  btp_mem_if #(
      .ADDR_W(SPY_MEM_ADDR_W),
      .DATA_W(APB_DATA_W)
  ) spy_access ();

  btp_mem_if #(
      .ADDR_W(TEST_MEM_ADDR_W),
      .DATA_W(APB_DATA_W)
  ) test_access ();

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  btp_control u_control (
      .clk           (clk),
      .rst_n         (rst_n),
      .presetn       (presetn),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .adc_valid     (adc_valid),
      .adc_strobe    (adc_strobe),
      .cmd_bcr       (cmd_bcr),
      .cmd_l1a       (cmd_l1a),
      .cmd_test_pulse(cmd_test_pulse),
      .cmd_resync    (cmd_resync),
      .timing        (timing.control),
      .cfg           (cfg.control),
      .frame         (frame.control),
      .lut_access    (lut_access.master),
      .raw_ctrl      (raw_ctrl.control),
      .raw_access    (raw_access.master),
      .spy_access    (spy_access.master),
      .play          (play.control),
      .test_access   (test_access.master)
  );

  // ---------------------------------------------------------------------------
  // Trigger path
  // ---------------------------------------------------------------------------
  btp_ingress u_ingress (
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

  btp_fir_array u_fir (
      .clk    (clk),
      .rst_n  (rst_n),
      .timing (timing.unit),
      .cfg    (cfg.fir),
      .samples(samples.sink),
      .results(results.source)
  );

  btp_peak_energy u_peak (
      .clk       (clk),
      .rst_n     (rst_n),
      .timing    (timing.unit),
      .cfg       (cfg.peak),
      .results   (results.sink),
      .energies  (energies.source),
      .lut_access(lut_access.slave)
  );

  btp_framer u_framer (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg.framer),
      .energies   (energies.sink),
      .frame      (frame.framer),
      .slots      (slots.framer),
      .lane_data  (lane_data),
      .frame_start(frame_start)
  );

  // ---------------------------------------------------------------------------
  // Raw path
  // ---------------------------------------------------------------------------
  btp_history u_history (
      .clk       (clk),
      .rst_n     (rst_n),
      .timing    (timing.unit),
      .raw       (raw.sink),
      .spy       (energies.spy),
      .hist      (hist.history),
      .raw_ctrl  (raw_ctrl.history),
      .raw_access(raw_access.slave),
      .spy_access(spy_access.slave)
  );

  btp_readout u_readout (
      .clk     (clk),
      .rst_n   (rst_n),
      .timing  (timing.unit),
      .hist    (hist.readout),
      .raw_ctrl(raw_ctrl.readout),
      .slots   (slots.readout)
  );

endmodule
