// =============================================================================
// btp_frame_if.sv : frame descriptor from the crossing timer
// =============================================================================

interface btp_frame_if;
  import btp_pkg::*;

  logic                 start;
  logic [SLOT_W-1:0]    slot;
  logic [XING_W-1:0]    xing_num;
  logic                 bank;
  logic                 misaligned;
  logic                 input_error;
  logic                 cmd_error;
  logic                 frozen;
  logic                 playback;

  modport control(
    output start,
    output slot,
    output xing_num,
    output bank,
    output misaligned,
    output input_error,
    output cmd_error,
    output frozen,
    output playback
  );

  modport framer(
    input start,
    input slot,
    input xing_num,
    input bank,
    input misaligned,
    input input_error,
    input cmd_error,
    input frozen,
    input playback
  );
endinterface
