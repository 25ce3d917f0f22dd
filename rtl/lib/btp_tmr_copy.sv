// =============================================================================
// btp_tmr_copy.sv : one copy of a triplicated register
// =============================================================================

// Each copy sits in its own kept module, because synthesis merges flops with
// identical inputs inside one module and would leave a single copy.
(* keep_hierarchy *)
module btp_tmr_copy #(
  parameter int unsigned      WIDTH       = 1,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic [WIDTH-1:0] next_value,
  output logic [WIDTH-1:0] value
);

  (* keep *) logic [WIDTH-1:0] value_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value_q <= RESET_VALUE;
    end else begin
      value_q <= next_value;
    end
  end

  assign value = value_q;

endmodule
