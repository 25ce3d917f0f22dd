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

  logic [COPIES-1:0][WIDTH-1:0] copy_value;
  logic                         copy_clk;
  logic [WIDTH-1:0]             next_value;

  // Copies clocked only on a write, a scrub or reset
  btp_clock_gate u_gate (
    .clk      (clk),
    .enable   (write_en || scrub || !rst_n),
    .gated_clk(copy_clk)
  );

  assign next_value = write_en ? write_data : value;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    btp_tmr_copy #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
    ) u_copy (
      .clk       (copy_clk),
      .rst_n     (rst_n),
      .next_value(next_value),
      .value     (copy_value[copy])
    );
  end

  // Majority vote
  assign value = (copy_value[0] & copy_value[1]) | (copy_value[1] & copy_value[2]) | (copy_value[0] & copy_value[2]);

  assign mismatch = (copy_value[0] != value) || (copy_value[1] != value) || (copy_value[2] != value);

endmodule
