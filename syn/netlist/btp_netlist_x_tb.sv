// =============================================================================
// btp_netlist_x_tb.sv : reset from X of the synthesized netlist
// =============================================================================

`timescale 1ns / 1ps

module btp_netlist_x_tb;

  localparam integer RESET_CYCLES = 24;
  localparam integer SETTLE_CYCLES = 4;
  localparam integer RUN_CYCLES = 300;
  localparam integer MAX_REPORTS = 10;
  localparam real CLK_HALF_NS = 1.136;

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;

  always #(CLK_HALF_NS) clk = !clk;

  // ---------------------------------------------------------------------------
  // Design ports, inputs idle
  // ---------------------------------------------------------------------------
  `include "btp_netlist_ports.svh"

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------
  integer cycle = 0;
  integer errors = 0;
  integer checked = 0;

  task automatic fail(input string what);
    errors = errors + 1;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR cycle %0d rst_n=%b presetn=%b: %0s", cycle, rst_n, presetn, what);
      $display("  frame_start=%b pready=%b pslverr=%b prdata=%h", frame_start, pready, pslverr,
               prdata);
      $display("  lane_data=%h", lane_data);
    end
  endtask

  // Outputs are sampled half a cycle after each edge. In reset the interface
  // specification requires idle lanes and a quiet APB slave, after it the
  // outputs must be known and the lanes idle, because no strobe arrives.
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (cycle > SETTLE_CYCLES) begin
      checked = checked + 1;
      if (^{frame_start, pready, pslverr} === 1'bx) fail("frame_start, pready or pslverr unknown");
      if (^prdata === 1'bx) fail("prdata unknown");
      if (^lane_data === 1'bx) fail("lane_data unknown");
      if (lane_data !== '0) fail("lane_data not idle");
      if (frame_start !== 1'b0) fail("frame_start not idle");
      if (!presetn && {pready, pslverr, prdata} !== '0) fail("APB outputs not low in reset");
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #(CLK_HALF_NS / 2);
    rst_n   = 1'b1;
    presetn = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);
    @(negedge clk);
    if (errors == 0 && checked > 0) begin
      $display("PASS netlist_x: %0d cycles checked, %0d of them in reset", checked,
               RESET_CYCLES - SETTLE_CYCLES);
      $finish;
    end
    $display("FAIL netlist_x: %0d errors in %0d cycles checked", errors, checked);
    $fatal(1);
  end

endmodule
