// =============================================================================
// btp_play_if.sv : playback commands and status
// =============================================================================

interface btp_play_if;
  import btp_pkg::*;

  // Requests from control, one-cycle pulses
  logic                   arm;
  logic                   start;
  logic                   stop;
  logic                   test_pulse;

  // Run settings, taken at the start of a run
  logic [TEST_XING_W-1:0] last_xing;
  logic                   loop;

  // Status from ingress
  logic                   running;
  logic                   armed;
  logic                   played;

  modport control(
    output arm,
    output start,
    output stop,
    output test_pulse,
    output last_xing,
    output loop,
    input  running,
    input  armed,
    input  played
  );

  modport ingress(
    input  arm,
    input  start,
    input  stop,
    input  test_pulse,
    input  last_xing,
    input  loop,
    output running,
    output armed,
    output played
  );
endinterface
