// =============================================================================
// btp_pnr_history.sv : flat-port layout wrapper of the histories
// =============================================================================

module btp_pnr_history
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

    input logic                  raw_valid,
    input logic [BEAT_IDX_W-1:0] raw_beat,
    input logic                  raw_enabled,
    input logic [    BEAT_W-1:0] raw_data,

    input logic                                  spy_active,
    input logic [     SCHED_W-1:0]               spy_sched,
    input logic [ENERGY_PORTS-1:0]               spy_we,
    input logic [ENERGY_PORTS-1:0][CH_IDX_W-1:0] spy_channel,
    input logic [ENERGY_PORTS-1:0][ENERGY_W-1:0] spy_energy,
    input logic [ENERGY_PORTS-1:0][   SPY_W-1:0] spy_spy_even,
    input logic [ENERGY_PORTS-1:0][   SPY_W-1:0] spy_spy_odd,
    input logic [ENERGY_PORTS-1:0]               spy_nonzero,

    input  logic                     hist_read_req,
    input  logic [  HIST_ADDR_W-1:0] hist_read_addr,
    output logic                     hist_read_valid,
    output logic                     hist_copy_hold,
    output logic [       BEAT_W-1:0] hist_read_data,
    output logic [   XING_SEQ_W-1:0] hist_current_seq,
    output logic [   XING_SEQ_W-1:0] hist_first_seq,
    output logic [   XING_SEQ_W-1:0] hist_last_seq,
    output logic                     hist_any_recorded,
    output logic                     hist_recording,
    input  logic [EVENT_COUNT_W-1:0] hist_events_accepted,
    input  logic [EVENT_COUNT_W-1:0] hist_events_copied,
    input  logic                     hist_event_allocate,

    input  logic                  raw_ctrl_accept,
    input  logic                  raw_ctrl_trigger_raw,
    input  logic                  raw_ctrl_trigger_spy,
    input  logic                  raw_ctrl_unfreeze_raw,
    input  logic                  raw_ctrl_unfreeze_spy,
    input  logic                  raw_ctrl_freeze_raw_on_accept,
    input  logic                  raw_ctrl_freeze_spy_on_accept,
    output logic                  raw_ctrl_raw_frozen,
    output logic                  raw_ctrl_spy_frozen,
    output logic [HIST_POS_W-1:0] raw_ctrl_raw_pos,
    output logic [    XING_W-1:0] raw_ctrl_raw_pos_xing,
    output logic [ SPY_POS_W-1:0] raw_ctrl_spy_pos,
    output logic [    XING_W-1:0] raw_ctrl_spy_pos_xing,

    input  logic                      raw_access_req,
    input  logic                      raw_access_write,
    input  logic [RAW_MEM_ADDR_W-1:0] raw_access_addr,
    input  logic [    APB_DATA_W-1:0] raw_access_wdata,
    output logic                      raw_access_ack,
    output logic                      raw_access_error,
    output logic [    APB_DATA_W-1:0] raw_access_rdata,

    input  logic                      spy_access_req,
    input  logic                      spy_access_write,
    input  logic [SPY_MEM_ADDR_W-1:0] spy_access_addr,
    input  logic [    APB_DATA_W-1:0] spy_access_wdata,
    output logic                      spy_access_ack,
    output logic                      spy_access_error,
    output logic [    APB_DATA_W-1:0] spy_access_rdata
);

  btp_timing_if timing ();
  btp_raw_if raw ();
  btp_energy_if spy ();
  btp_hist_if hist ();
  btp_raw_ctrl_if raw_ctrl ();
  btp_mem_if #(
      .ADDR_W(RAW_MEM_ADDR_W),
      .DATA_W(APB_DATA_W)
  ) raw_access ();
  btp_mem_if #(
      .ADDR_W(SPY_MEM_ADDR_W),
      .DATA_W(APB_DATA_W)
  ) spy_access ();

  // ---------------------------------------------------------------------------
  // Interface fields and ports
  // ---------------------------------------------------------------------------
  assign timing.locked                 = timing_locked;
  assign timing.phase                  = timing_phase;
  assign timing.slot                   = timing_slot;
  assign timing.relock                 = timing_relock;
  assign timing.bank                   = timing_bank;
  assign timing.xing_num               = timing_xing_num;

  assign raw.valid                     = raw_valid;
  assign raw.beat                      = raw_beat;
  assign raw.enabled                   = raw_enabled;
  assign raw.data                      = raw_data;

  assign spy.active                    = spy_active;
  assign spy.sched                     = spy_sched;
  assign spy.we                        = spy_we;
  assign spy.channel                   = spy_channel;
  assign spy.energy                    = spy_energy;
  assign spy.spy_even                  = spy_spy_even;
  assign spy.spy_odd                   = spy_spy_odd;
  assign spy.nonzero                   = spy_nonzero;

  assign hist.read_req                 = hist_read_req;
  assign hist.read_addr                = hist_read_addr;
  assign hist_read_valid               = hist.read_valid;
  assign hist_copy_hold                = hist.copy_hold;
  assign hist_read_data                = hist.read_data;
  assign hist_current_seq              = hist.current_seq;
  assign hist_first_seq                = hist.first_seq;
  assign hist_last_seq                 = hist.last_seq;
  assign hist_any_recorded             = hist.any_recorded;
  assign hist_recording                = hist.recording;
  assign hist.events_accepted          = hist_events_accepted;
  assign hist.events_copied            = hist_events_copied;
  assign hist.event_allocate           = hist_event_allocate;

  assign raw_ctrl.accept               = raw_ctrl_accept;
  assign raw_ctrl.trigger_raw          = raw_ctrl_trigger_raw;
  assign raw_ctrl.trigger_spy          = raw_ctrl_trigger_spy;
  assign raw_ctrl.unfreeze_raw         = raw_ctrl_unfreeze_raw;
  assign raw_ctrl.unfreeze_spy         = raw_ctrl_unfreeze_spy;
  assign raw_ctrl.freeze_raw_on_accept = raw_ctrl_freeze_raw_on_accept;
  assign raw_ctrl.freeze_spy_on_accept = raw_ctrl_freeze_spy_on_accept;
  assign raw_ctrl_raw_frozen           = raw_ctrl.raw_frozen;
  assign raw_ctrl_spy_frozen           = raw_ctrl.spy_frozen;
  assign raw_ctrl_raw_pos              = raw_ctrl.raw_pos;
  assign raw_ctrl_raw_pos_xing         = raw_ctrl.raw_pos_xing;
  assign raw_ctrl_spy_pos              = raw_ctrl.spy_pos;
  assign raw_ctrl_spy_pos_xing         = raw_ctrl.spy_pos_xing;

  assign raw_access.req                = raw_access_req;
  assign raw_access.write              = raw_access_write;
  assign raw_access.addr               = raw_access_addr;
  assign raw_access.wdata              = raw_access_wdata;
  assign raw_access_ack                = raw_access.ack;
  assign raw_access_error              = raw_access.error;
  assign raw_access_rdata              = raw_access.rdata;

  assign spy_access.req                = spy_access_req;
  assign spy_access.write              = spy_access_write;
  assign spy_access.addr               = spy_access_addr;
  assign spy_access.wdata              = spy_access_wdata;
  assign spy_access_ack                = spy_access.ack;
  assign spy_access_error              = spy_access.error;
  assign spy_access_rdata              = spy_access.rdata;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  btp_history u_unit (
      .clk       (clk),
      .rst_n     (rst_n),
      .timing    (timing.unit),
      .raw       (raw.sink),
      .spy       (spy.spy),
      .hist      (hist.history),
      .raw_ctrl  (raw_ctrl.history),
      .raw_access(raw_access.slave),
      .spy_access(spy_access.slave)
  );

endmodule
