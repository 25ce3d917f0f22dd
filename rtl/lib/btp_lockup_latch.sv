// =============================================================================
// btp_lockup_latch.sv : lockup latches in front of RAM macro pins
// =============================================================================

module btp_lockup_latch #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] data_in,
    output logic [WIDTH-1:0] data_out
);

  // Transparent while clk is low
  always_latch begin
    if (!clk) begin
      data_out = data_in;
    end
  end

endmodule
