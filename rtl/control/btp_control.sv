// =============================================================================
// btp_control.sv : APB slave, configuration and crossing timer
// =============================================================================

module btp_control
  import btp_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  presetn,
    input  logic                                  psel,
    input  logic                                  penable,
    input  logic                                  pwrite,
    input  logic                 [APB_ADDR_W-1:0] paddr,
    input  logic                 [APB_DATA_W-1:0] pwdata,
    output logic                 [APB_DATA_W-1:0] prdata,
    output logic                                  pready,
    output logic                                  pslverr,
    input  logic                                  adc_valid,
    input  logic                                  adc_strobe,
    input  logic                                  cmd_bcr,
    input  logic                                  cmd_l1a,
    input  logic                                  cmd_test_pulse,
    input  logic                                  cmd_resync,
           btp_timing_if.control                  timing,
           btp_cfg_if.control                     cfg,
           btp_frame_if.control                   frame,
           btp_mem_if.master                      lut_access
);

  localparam int unsigned COUNT_W = 32;

  // ---------------------------------------------------------------------------
  // Timer and register file links
  // ---------------------------------------------------------------------------
  logic               locked_next;
  logic               resync_pending_next;
  logic               misaligned_next;
  logic               input_error_next;
  logic               cmd_error_next;
  logic [ XING_W-1:0] xing_num_next;
  logic [COUNT_W-1:0] misalign_count_next;
  logic [COUNT_W-1:0] input_err_count_next;
  logic [COUNT_W-1:0] cmd_err_count_next;
  logic [COUNT_W-1:0] l1a_count_next;
  logic               swap_boundary;
  logic               clear_misaligned;
  logic               clear_input_error;
  logic               clear_cmd_error;
  logic               clear_misalign_count;
  logic               clear_input_err_count;
  logic               clear_cmd_err_count;
  logic               clear_l1a_count;
  logic [ XING_W-1:0] orbit_len;
  logic [ XING_W-1:0] bcr_offset;
  logic               bank;

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  btp_ctrl_regs u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .presetn              (presetn),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .paddr                (paddr),
      .pwdata               (pwdata),
      .prdata               (prdata),
      .pready               (pready),
      .pslverr              (pslverr),
      .lut_req              (lut_access.req),
      .lut_write            (lut_access.write),
      .lut_addr             (lut_access.addr),
      .lut_wdata            (lut_access.wdata),
      .lut_ack              (lut_access.ack),
      .lut_rdata            (lut_access.rdata),
      .locked_next          (locked_next),
      .resync_pending_next  (resync_pending_next),
      .misaligned_next      (misaligned_next),
      .input_error_next     (input_error_next),
      .cmd_error_next       (cmd_error_next),
      .xing_num_next        (xing_num_next),
      .misalign_count_next  (misalign_count_next),
      .input_err_count_next (input_err_count_next),
      .cmd_err_count_next   (cmd_err_count_next),
      .l1a_count_next       (l1a_count_next),
      .swap_boundary        (swap_boundary),
      .clear_misaligned     (clear_misaligned),
      .clear_input_error    (clear_input_error),
      .clear_cmd_error      (clear_cmd_error),
      .clear_misalign_count (clear_misalign_count),
      .clear_input_err_count(clear_input_err_count),
      .clear_cmd_err_count  (clear_cmd_err_count),
      .clear_l1a_count      (clear_l1a_count),
      .mask                 (cfg.mask),
      .pedestal             (cfg.pedestal),
      .phase_sel            (cfg.phase_sel),
      .delay                (cfg.delay),
      .scale                (cfg.scale),
      .coef                 (cfg.coef),
      .lane_mode            (cfg.lane_mode),
      .lane_const           (cfg.lane_const),
      .orbit_len            (orbit_len),
      .bcr_offset           (bcr_offset),
      .bank                 (bank)
  );

  // ---------------------------------------------------------------------------
  // Crossing timer
  // ---------------------------------------------------------------------------
  btp_xing_timer u_timer (
      .clk                  (clk),
      .rst_n                (rst_n),
      .adc_valid            (adc_valid),
      .adc_strobe           (adc_strobe),
      .cmd_bcr              (cmd_bcr),
      .cmd_l1a              (cmd_l1a),
      .cmd_test_pulse       (cmd_test_pulse),
      .cmd_resync           (cmd_resync),
      .orbit_len            (orbit_len),
      .bcr_offset           (bcr_offset),
      .bank                 (bank),
      .clear_misaligned     (clear_misaligned),
      .clear_input_error    (clear_input_error),
      .clear_cmd_error      (clear_cmd_error),
      .clear_misalign_count (clear_misalign_count),
      .clear_input_err_count(clear_input_err_count),
      .clear_cmd_err_count  (clear_cmd_err_count),
      .clear_l1a_count      (clear_l1a_count),
      .locked               (timing.locked),
      .phase                (timing.phase),
      .slot                 (timing.slot),
      .relock               (timing.relock),
      .swap_boundary        (swap_boundary),
      .frame_start          (frame.start),
      .frame_slot           (frame.slot),
      .frame_xing_num       (frame.xing_num),
      .frame_bank           (frame.bank),
      .frame_misaligned     (frame.misaligned),
      .frame_input_error    (frame.input_error),
      .frame_cmd_error      (frame.cmd_error),
      .locked_next          (locked_next),
      .resync_pending_next  (resync_pending_next),
      .misaligned_next      (misaligned_next),
      .input_error_next     (input_error_next),
      .cmd_error_next       (cmd_error_next),
      .xing_num_next        (xing_num_next),
      .misalign_count_next  (misalign_count_next),
      .input_err_count_next (input_err_count_next),
      .cmd_err_count_next   (cmd_err_count_next),
      .l1a_count_next       (l1a_count_next)
  );

  assign timing.bank = bank;

endmodule
