// =============================================================================
// btp_fir_window.sv : nine-sample window of one channel
// =============================================================================

module btp_fir_window (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              write_en,
    input  logic [btp_pkg::HALVES-1:0][btp_pkg::SAMPLE_W-1:0] write_sample,
    input  logic [btp_pkg::HALVES-1:0]                        write_sat,
    output logic [btp_pkg::WINDOW-1:0][btp_pkg::SAMPLE_W-1:0] window_sample,
    output logic [btp_pkg::WINDOW-1:0]                        window_sat
);
  import btp_pkg::*;

  localparam int unsigned KEPT = WINDOW - HALVES;

  logic window_clk;

  // The window is cleared by reset, so the first outputs after reset see a
  // zero history instead of undefined data.
  btp_clock_gate u_gate (
      .clk      (clk),
      .enable   (write_en || !rst_n),
      .gated_clk(window_clk)
  );

  // Shift by two, newest at position 0
  always_ff @(posedge window_clk) begin
    if (!rst_n) begin
      window_sample <= '0;
      window_sat    <= '0;
    end else begin
      window_sample <= {window_sample[KEPT-1:0], write_sample[0], write_sample[1]};
      window_sat    <= {window_sat[KEPT-1:0], write_sat[0], write_sat[1]};
    end
  end

endmodule
