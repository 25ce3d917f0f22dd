// =============================================================================
// DFFHQx4_ASAP7_75t_R.v : simulation model of the ASAP7 flop cell
// =============================================================================

// Replaces the UDP model of the platform library in the gate-level build. The
// state is a plain register, so a test can write it, and Verilator evaluates
// it faster than the UDP table. ORFS's dff.v does the same for DFFHQN.
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D;
  input CLK;

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
