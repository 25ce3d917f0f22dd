// =============================================================================
// btp_raw_ctrl_if.sv : raw-path commands, settings and status
// =============================================================================

interface btp_raw_ctrl_if;
  import btp_pkg::*;

  // Commands, one-cycle pulses
  logic                     accept;
  logic                     resync;
  logic                     trigger_raw;
  logic                     trigger_spy;
  logic                     unfreeze_raw;
  logic                     unfreeze_spy;

  // Settings
  logic [LOOKBACK_W-1:0]    lookback;
  logic [NSAMPLES_W-1:0]    nsamples;
  logic                     freeze_raw_on_accept;
  logic                     freeze_spy_on_accept;

  // Status
  logic                     raw_frozen;
  logic                     spy_frozen;
  logic                     dropped;
  logic [EVENT_NUM_W-1:0]   event_num;
  logic [HIST_POS_W-1:0]    raw_pos;
  logic [XING_W-1:0]        raw_pos_xing;
  logic [SPY_POS_W-1:0]     spy_pos;
  logic [XING_W-1:0]        spy_pos_xing;

  modport control(
    output accept,
    output resync,
    output trigger_raw,
    output trigger_spy,
    output unfreeze_raw,
    output unfreeze_spy,
    output lookback,
    output nsamples,
    output freeze_raw_on_accept,
    output freeze_spy_on_accept,
    input  raw_frozen,
    input  spy_frozen,
    input  dropped,
    input  event_num,
    input  raw_pos,
    input  raw_pos_xing,
    input  spy_pos,
    input  spy_pos_xing
  );

  modport history(
    input  accept,
    input  trigger_raw,
    input  trigger_spy,
    input  unfreeze_raw,
    input  unfreeze_spy,
    input  freeze_raw_on_accept,
    input  freeze_spy_on_accept,
    output raw_frozen,
    output spy_frozen,
    output raw_pos,
    output raw_pos_xing,
    output spy_pos,
    output spy_pos_xing
  );

  modport readout(
    input  accept,
    input  resync,
    input  lookback,
    input  nsamples,
    output dropped,
    output event_num
  );
endinterface
