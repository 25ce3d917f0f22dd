// =============================================================================
// fakeram7_256x32.sv : simulation model of the ASAP7 256 x 32 RAM macro
// =============================================================================

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  localparam int unsigned DEPTH = 256;
  localparam int unsigned WIDTH = 32;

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
  end

  // The Liberty charges power on every clock edge, so the wrapper must gate the
  // clock of a tile that is not accessed.
  always @(posedge clk) begin
    if (ce_in !== 1'b1) begin
      $error("%m clocked without ce_in");
    end
  end

  // Backdoor load
  string key;

  initial key = btp_macro_pkg::path_key($sformatf("%m"));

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

endmodule
