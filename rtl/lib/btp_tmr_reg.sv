// =============================================================================
// btp_tmr_reg.sv : triplicated configuration register with voter
// =============================================================================

(* keep_hierarchy *)
module btp_tmr_reg #(
  parameter int unsigned     WIDTH      = 1,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             write_en,
  input  logic [WIDTH-1:0] write_data,
  input  logic             scrub,
  output logic [WIDTH-1:0] value,
  output logic             mismatch
);

  localparam int unsigned COPIES = 3;

  // The copies share every input, so synthesis would merge them into one
  // flop. keep stops that, and the voter stays a real majority gate.
  (* keep *) logic [COPIES-1:0][WIDTH-1:0] copy_q;

  logic             copy_clk;
  logic [WIDTH-1:0] next_value;

  // Copies clocked only on a write, a scrub or reset
  btp_clock_gate u_gate (
    .clk      (clk),
    .enable   (write_en || scrub || !rst_n),
    .gated_clk(copy_clk)
  );

  assign next_value = write_en ? write_data : value;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    always_ff @(posedge copy_clk) begin
      if (!rst_n) begin
        copy_q[copy] <= RESET_VALUE;
      end else begin
        copy_q[copy] <= next_value;
      end
    end
  end

  // Majority vote
  assign value = (copy_q[0] & copy_q[1]) | (copy_q[1] & copy_q[2]) | (copy_q[0] & copy_q[2]);

  assign mismatch = (copy_q[0] != value) || (copy_q[1] != value) || (copy_q[2] != value);

endmodule
