// =============================================================================
// btp_pnr_framer.sv : flat-port layout wrapper of the framer
// =============================================================================

module btp_pnr_framer
  import btp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lane configuration
    input logic [NUM_LANES-1:0][ LANE_MODE_W-1:0] lane_mode,
    input logic [NUM_LANES-1:0][LANE_CONST_W-1:0] lane_const,

    // Energy store writes
    input logic                                  energy_active,
    input logic [     SCHED_W-1:0]               energy_sched,
    input logic [      SLOT_W-1:0]               energy_slot,
    input logic [ENERGY_PORTS-1:0]               energy_we,
    input logic [ENERGY_PORTS-1:0][CH_IDX_W-1:0] energy_channel,
    input logic [ENERGY_PORTS-1:0][ENERGY_W-1:0] energy_value,
    input logic [ENERGY_PORTS-1:0]               energy_sat,
    input logic [ENERGY_PORTS-1:0]               energy_warm,
    input logic [ENERGY_PORTS-1:0][   SPY_W-1:0] energy_spy_even,
    input logic [ENERGY_PORTS-1:0][   SPY_W-1:0] energy_spy_odd,
    input logic [ENERGY_PORTS-1:0]               energy_nonzero,

    // Frame descriptor
    input logic              frame_start_request,
    input logic [SLOT_W-1:0] frame_slot,
    input logic [XING_W-1:0] frame_xing_num,
    input logic              frame_bank,
    input logic              frame_misaligned,
    input logic              frame_input_error,
    input logic              frame_cmd_error,
    input logic              frame_frozen,
    input logic              frame_playback,

    // Raw slots
    input  logic [SLOT_COUNT_W-1:0]                 slot_ready_count,
    input  logic [   NUM_LANES-1:0][RAW_SLOT_W-1:0] slot_data,
    input  logic [   NUM_LANES-1:0]                 slot_first,
    input  logic [   NUM_LANES-1:0]                 slot_last,
    input  logic                                    slot_overflow,
    output logic                                    slot_take,
    output logic [SLOT_COUNT_W-1:0]                 slot_take_count,

    // Lanes
    output logic [NUM_LANES*LANE_WIDTH-1:0] lane_data,
    output logic                            frame_start
);

  btp_cfg_if cfg ();
  btp_energy_if energies ();
  btp_frame_if frame ();
  btp_slot_if slots ();

  // ---------------------------------------------------------------------------
  // Interface fields from ports
  // ---------------------------------------------------------------------------
  assign cfg.lane_mode     = lane_mode;
  assign cfg.lane_const    = lane_const;

  assign energies.active   = energy_active;
  assign energies.sched    = energy_sched;
  assign energies.slot     = energy_slot;
  assign energies.we       = energy_we;
  assign energies.channel  = energy_channel;
  assign energies.energy   = energy_value;
  assign energies.sat      = energy_sat;
  assign energies.warm     = energy_warm;
  assign energies.spy_even = energy_spy_even;
  assign energies.spy_odd  = energy_spy_odd;
  assign energies.nonzero  = energy_nonzero;

  assign frame.start       = frame_start_request;
  assign frame.slot        = frame_slot;
  assign frame.xing_num    = frame_xing_num;
  assign frame.bank        = frame_bank;
  assign frame.misaligned  = frame_misaligned;
  assign frame.input_error = frame_input_error;
  assign frame.cmd_error   = frame_cmd_error;
  assign frame.frozen      = frame_frozen;
  assign frame.playback    = frame_playback;

  assign slots.ready_count = slot_ready_count;
  assign slots.data        = slot_data;
  assign slots.first       = slot_first;
  assign slots.last        = slot_last;
  assign slots.overflow    = slot_overflow;
  assign slot_take         = slots.take;
  assign slot_take_count   = slots.take_count;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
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

endmodule
