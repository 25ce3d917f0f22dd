// =============================================================================
// btp_clock_gate.sv : integrated clock gate wrapper
// =============================================================================

module btp_clock_gate (
  input  logic clk,
  input  logic enable,
  output logic gated_clk
);

`ifdef BTP_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
    .CLK (clk),
    .ENA (enable),
    .SE  (1'b0),
    .GCLK(gated_clk)
  );
`else
  // Enable latch
  logic enable_latched;

  always_latch begin
    if (!clk) begin
      enable_latched = enable;
    end
  end

  assign gated_clk = clk & enable_latched;
`endif

endmodule
