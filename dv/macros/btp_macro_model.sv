// =============================================================================
// btp_macro_model.sv : simulation model of a one-port RAM macro
// =============================================================================

module btp_macro_model #(
    parameter  int unsigned DEPTH  = 512,
    parameter  int unsigned WIDTH  = 8,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Read data is defined only after a read access. The macro has no write
  // mask and no read-through, so a write or an edge without ce_in leaves the
  // output unknown.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end

    // A write with an unknown enable or address, as in a netlist started from
    // X, may land anywhere, so the whole array becomes unknown.
    if (ce_in !== 1'b0 && we_in !== 1'b0 && ^{ce_in, we_in, addr_in} === 1'bx) begin
      for (int word = 0; word < DEPTH; word++) begin
        mem[word] <= 'x;
      end
    end
  end

  // The Liberty charges power on every clock edge, so the wrapper must gate the
  // clock of a tile that is not accessed.
  always @(posedge clk) begin
    if (ce_in !== 1'b1) begin
      $error("%m clocked without ce_in");
    end
  end

  // Backdoor load, keyed by the path of the macro instance above this model.
  // Icarus has no associative arrays, so its builds go without it.
`ifndef __ICARUS__
  string key;

  initial key = btp_macro_pkg::path_key(btp_macro_pkg::parent_path($sformatf("%m")));

  initial begin
    forever begin
      @(btp_macro_pkg::load);
      if (btp_macro_pkg::images.exists(key)) begin
        foreach (btp_macro_pkg::images[key][address]) begin
          mem[address] = WIDTH'(btp_macro_pkg::images[key][address]);
        end
        btp_macro_pkg::images.delete(key);
      end
    end
  end
`endif

endmodule
