// =============================================================================
// btp_clock_gate.sv : integrated clock gate wrapper
// =============================================================================

module btp_clock_gate #(
    // Read only with BTP_ASAP7, where the cells exist
    /* verilator lint_off UNUSEDPARAM */
    parameter bit MACRO_DRIVE = 1'b0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic clk,
    input  logic enable,
    output logic gated_clk
);

`ifdef BTP_ASAP7
  // A macro clock pin is the only sink of its gate, so clock-tree synthesis
  // puts no buffer after the gate. The x1 cell left 850 ps edges on the
  // wire to the pin, so a macro gate uses the x4 cell.
  if (MACRO_DRIVE) begin : g_macro
    ICGx4_ASAP7_75t_R u_icg (
        .CLK (clk),
        .ENA (enable),
        .SE  (1'b0),
        .GCLK(gated_clk)
    );
  end else begin : g_logic
    ICGx1_ASAP7_75t_R u_icg (
        .CLK (clk),
        .ENA (enable),
        .SE  (1'b0),
        .GCLK(gated_clk)
    );
  end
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
