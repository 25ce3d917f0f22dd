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
  // clock of a tile that is not accessed. Icarus only prints $error, so every
  // model also prints its counts at the end, and the netlist runs fail when a
  // count is missing or an edge came without ce_in.
  int edges = 0;
  int edges_without_ce = 0;

  always @(posedge clk) begin
    edges = edges + 1;
    if (ce_in !== 1'b1) begin
      edges_without_ce = edges_without_ce + 1;
      $error("%m clocked without ce_in");
    end
  end

  final begin
    $display("MACRO_EDGES %0d %0d %m", edges, edges_without_ce);
  end

`ifdef __ICARUS__
  // Zero-delay race in a netlist run. An input that switches in the time step
  // of the clock edge, before the edge has reached this model through its
  // clock gate, would be taken with its new value, so the run stops. The
  // change shows either as a value not yet seen or as a change at this time.
  // Unknown clock edges before reset are left to the check above.
  logic    [ADDR_W+WIDTH+1:0] input_seen;
  realtime                    input_time = -1.0;

  always @(ce_in or we_in or addr_in or wd_in) begin
    input_seen = {ce_in, we_in, addr_in, wd_in};
    input_time = $realtime;
  end

  always @(posedge clk) begin
    if (clk === 1'b1 && input_time >= 0.0 &&
        (input_time == $realtime || input_seen !== {ce_in, we_in, addr_in, wd_in})) begin
      $fatal(1, "%m input switched in the time step of its clock edge");
    end
  end
`endif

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
