// =============================================================================
// btp_replay_flop.v : flop cell with clock-to-Q delay for replay
// =============================================================================

`timescale 1ns / 1ps

// The platform model of the flop switches its output in the same time step as
// the clock edge. A macro or flop behind a clock gate sees its edge a few delta
// cycles later, so it could sample the new value of a flop on the ungated
// clock, as a write enable that has already fallen. The replay keeps the
// platform model under another name and delays its output by about the
// cell's clock-to-Q time, which puts every clock edge before every data change.
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output Q;
  input D;
  input CLK;

  wire core_q;

  DFFHQx4_ASAP7_75t_R_core u_core (
      .Q  (core_q),
      .D  (D),
      .CLK(CLK)
  );

  // Clock-to-Q of 50 ps, written as a literal so that the activity file
  // holds no real-valued variable, which OpenSTA's VCD reader refuses
  assign #0.05 Q = core_q;

endmodule
