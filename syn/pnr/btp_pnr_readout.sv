// =============================================================================
// btp_pnr_readout.sv : flat-port layout wrapper of the readout manager
// =============================================================================

module btp_pnr_readout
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

    output logic                     hist_read_req,
    output logic [  HIST_ADDR_W-1:0] hist_read_addr,
    input  logic                     hist_read_valid,
    input  logic                     hist_copy_hold,
    input  logic [       BEAT_W-1:0] hist_read_data,
    input  logic [   XING_SEQ_W-1:0] hist_current_seq,
    input  logic [   XING_SEQ_W-1:0] hist_first_seq,
    input  logic [   XING_SEQ_W-1:0] hist_last_seq,
    input  logic                     hist_any_recorded,
    input  logic                     hist_recording,
    output logic [EVENT_COUNT_W-1:0] hist_events_accepted,
    output logic [EVENT_COUNT_W-1:0] hist_events_copied,
    output logic                     hist_event_allocate,

    input  logic                   raw_ctrl_accept,
    input  logic                   raw_ctrl_resync,
    input  logic [ LOOKBACK_W-1:0] raw_ctrl_lookback,
    input  logic [ NSAMPLES_W-1:0] raw_ctrl_nsamples,
    output logic                   raw_ctrl_dropped,
    output logic [EVENT_NUM_W-1:0] raw_ctrl_event_num,

    output logic [SLOT_COUNT_W-1:0]                 slots_ready_count,
    output logic [   NUM_LANES-1:0][RAW_SLOT_W-1:0] slots_data,
    output logic [   NUM_LANES-1:0]                 slots_first,
    output logic [   NUM_LANES-1:0]                 slots_last,
    output logic                                    slots_overflow,
    input  logic                                    slots_take,
    input  logic [SLOT_COUNT_W-1:0]                 slots_take_count
);

  btp_timing_if timing ();
  btp_hist_if hist ();
  btp_raw_ctrl_if raw_ctrl ();
  btp_slot_if slots ();

  // ---------------------------------------------------------------------------
  // Interface fields and ports
  // ---------------------------------------------------------------------------
  assign timing.locked        = timing_locked;
  assign timing.phase         = timing_phase;
  assign timing.slot          = timing_slot;
  assign timing.relock        = timing_relock;
  assign timing.bank          = timing_bank;
  assign timing.xing_num      = timing_xing_num;

  assign hist_read_req        = hist.read_req;
  assign hist_read_addr       = hist.read_addr;
  assign hist.read_valid      = hist_read_valid;
  assign hist.copy_hold       = hist_copy_hold;
  assign hist.read_data       = hist_read_data;
  assign hist.current_seq     = hist_current_seq;
  assign hist.first_seq       = hist_first_seq;
  assign hist.last_seq        = hist_last_seq;
  assign hist.any_recorded    = hist_any_recorded;
  assign hist.recording       = hist_recording;
  assign hist_events_accepted = hist.events_accepted;
  assign hist_events_copied   = hist.events_copied;
  assign hist_event_allocate  = hist.event_allocate;

  assign raw_ctrl.accept      = raw_ctrl_accept;
  assign raw_ctrl.resync      = raw_ctrl_resync;
  assign raw_ctrl.lookback    = raw_ctrl_lookback;
  assign raw_ctrl.nsamples    = raw_ctrl_nsamples;
  assign raw_ctrl_dropped     = raw_ctrl.dropped;
  assign raw_ctrl_event_num   = raw_ctrl.event_num;

  assign slots_ready_count    = slots.ready_count;
  assign slots_data           = slots.data;
  assign slots_first          = slots.first;
  assign slots_last           = slots.last;
  assign slots_overflow       = slots.overflow;
  assign slots.take           = slots_take;
  assign slots.take_count     = slots_take_count;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  btp_readout u_unit (
      .clk     (clk),
      .rst_n   (rst_n),
      .timing  (timing.unit),
      .hist    (hist.readout),
      .raw_ctrl(raw_ctrl.readout),
      .slots   (slots.readout)
  );

endmodule
