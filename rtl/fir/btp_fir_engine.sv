// =============================================================================
// btp_fir_engine.sv : pipelined 8-tap multiply-accumulate engine
// =============================================================================

module btp_fir_engine (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             issue_valid,
    input  logic [ btp_pkg::TAPS-1:0][btp_pkg::SAMPLE_W-1:0] issue_sample,
    input  logic                                             issue_sat,
    input  logic [ btp_pkg::TAPS-1:0][  btp_pkg::COEF_W-1:0] issue_coef,
    output logic                                             result_valid,
    output logic [btp_pkg::FIR_W-1:0]                        result_value,
    output logic                                             result_sat
);
  import btp_pkg::*;

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  localparam int unsigned STAGE_OPERAND = 0;
  localparam int unsigned STAGE_PRODUCT = 1;
  localparam int unsigned STAGE_PAIR = 2;
  localparam int unsigned STAGE_QUAD = 3;
  localparam int unsigned STAGE_RESULT = 4;

  localparam int unsigned PAIRS = TAPS / 2;
  localparam int unsigned QUADS = TAPS / 4;
  localparam int unsigned PAIR_W = PRODUCT_W + 1;
  localparam int unsigned QUAD_W = PRODUCT_W + 2;

  logic [FIR_PIPE-1:0] valid_q;
  logic [FIR_PIPE-1:0] stage_enable;
  logic [FIR_PIPE-1:0] stage_clk;

  // Valid pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[FIR_PIPE-2:0], issue_valid};
    end
  end

  assign stage_enable = {valid_q[FIR_PIPE-2:0], issue_valid};

  // Stage clocks, each gated by the valid bit entering the stage
  for (genvar stage = 0; stage < FIR_PIPE; stage++) begin : g_stage
    btp_clock_gate u_gate (
        .clk      (clk),
        .enable   (stage_enable[stage]),
        .gated_clk(stage_clk[stage])
    );
  end

  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------
  logic [TAPS-1:0][SAMPLE_W-1:0] operand_sample_q;
  logic [TAPS-1:0][  COEF_W-1:0] operand_coef_q;
  logic                          operand_sat_q;

  always_ff @(posedge stage_clk[STAGE_OPERAND]) begin
    operand_sample_q <= issue_sample;
    operand_coef_q   <= issue_coef;
    operand_sat_q    <= issue_sat;
  end

  // ---------------------------------------------------------------------------
  // Products
  // ---------------------------------------------------------------------------
  logic signed [PRODUCT_W-1:0] product_q     [TAPS];
  logic                        product_sat_q;

  always_ff @(posedge stage_clk[STAGE_PRODUCT]) begin
    for (int tap = 0; tap < TAPS; tap++) begin
      product_q[tap] <= PRODUCT_W'($signed(operand_sample_q[tap])) *
          PRODUCT_W'($signed(operand_coef_q[tap]));
    end
    product_sat_q <= operand_sat_q;
  end

  // ---------------------------------------------------------------------------
  // Adder tree
  // ---------------------------------------------------------------------------
  logic signed [PAIR_W-1:0] pair_q     [PAIRS];
  logic                     pair_sat_q;
  logic signed [QUAD_W-1:0] quad_q     [QUADS];
  logic                     quad_sat_q;

  always_ff @(posedge stage_clk[STAGE_PAIR]) begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_q[pair] <= PAIR_W'(product_q[2*pair]) + PAIR_W'(product_q[2*pair+1]);
    end
    pair_sat_q <= product_sat_q;
  end

  always_ff @(posedge stage_clk[STAGE_QUAD]) begin
    for (int quad = 0; quad < QUADS; quad++) begin
      quad_q[quad] <= QUAD_W'(pair_q[2*quad]) + QUAD_W'(pair_q[2*quad+1]);
    end
    quad_sat_q <= pair_sat_q;
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  always_ff @(posedge stage_clk[STAGE_RESULT]) begin
    result_value <= FIR_W'(quad_q[0]) + FIR_W'(quad_q[1]);
    result_sat   <= quad_sat_q;
  end

  assign result_valid = valid_q[STAGE_RESULT];

endmodule
