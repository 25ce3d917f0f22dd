// =============================================================================
// btp_regfile.sv : 1R1W flop array with gated rows
// =============================================================================

module btp_regfile #(
  parameter int unsigned DEPTH  = 8,
  parameter int unsigned WIDTH  = 8,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              write_en,
  input  logic [ADDR_W-1:0] write_addr,
  input  logic [WIDTH-1:0]  write_data,
  input  logic [ADDR_W-1:0] read_addr,
  output logic [WIDTH-1:0]  read_data
);

  logic [DEPTH-1:0][WIDTH-1:0] rows;

  // Rows, each clocked only when written
  for (genvar row = 0; row < DEPTH; row++) begin : g_row
    logic             row_clk;
    logic [WIDTH-1:0] row_q;

    btp_clock_gate u_gate (
      .clk      (clk),
      .enable   (write_en && (write_addr == ADDR_W'(row))),
      .gated_clk(row_clk)
    );

    always_ff @(posedge row_clk) begin
      row_q <= write_data;
    end

    assign rows[row] = row_q;
  end

  // Read mux
  assign read_data = rows[read_addr];

endmodule
