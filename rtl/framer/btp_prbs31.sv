// =============================================================================
// btp_prbs31.sv : PRBS-31 generator, one word per step
// =============================================================================

module btp_prbs31 #(
    parameter int unsigned WIDTH = 64
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             advance,
    output logic [WIDTH-1:0] bits
);

  // ---------------------------------------------------------------------------
  // Polynomial x^31 + x^28 + 1
  // ---------------------------------------------------------------------------
  localparam int unsigned ORDER = 31;
  localparam int unsigned TAP = 28;
  localparam int unsigned SPAN = ORDER + WIDTH;

  // state_q[i] holds the bit sent i + 1 bits ago
  logic [ORDER-1:0] state_q;
  logic [ORDER-1:0] next_state;

  // ---------------------------------------------------------------------------
  // Next word, bits in time order
  // ---------------------------------------------------------------------------
  always_comb begin
    logic [SPAN-1:0] sequence_bits;

    for (int index = 0; index < ORDER; index++) begin
      sequence_bits[index] = state_q[ORDER-1-index];
    end
    for (int index = ORDER; index < SPAN; index++) begin
      sequence_bits[index] = sequence_bits[index-ORDER] ^ sequence_bits[index-TAP];
    end

    for (int index = 0; index < WIDTH; index++) begin
      bits[WIDTH-1-index] = sequence_bits[ORDER+index];
    end
    for (int index = 0; index < ORDER; index++) begin
      next_state[index] = sequence_bits[SPAN-1-index];
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic state_clk;

  btp_clock_gate u_state_gate (
      .clk      (clk),
      .enable   (advance || !rst_n),
      .gated_clk(state_clk)
  );

  always_ff @(posedge state_clk) begin
    if (!rst_n) begin
      state_q <= '1;
    end else begin
      state_q <= next_state;
    end
  end

endmodule
