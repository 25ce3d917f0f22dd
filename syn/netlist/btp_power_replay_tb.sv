// =============================================================================
// btp_power_replay_tb.sv : replay of recorded ports on the netlist
// =============================================================================

`timescale 1ns / 1ps

module btp_power_replay_tb;

  localparam integer MAX_REPORTS = 10;
  localparam real CLK_HALF_NS = 1.136;

  // ---------------------------------------------------------------------------
  // Clock and design ports
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;

  always #(CLK_HALF_NS) clk = !clk;

  `include "btp_netlist_ports.svh"

  // ---------------------------------------------------------------------------
  // Recorded line
  // ---------------------------------------------------------------------------
  integer              record_cycle;
  integer              window;
  integer              load;
  reg                  next_rst_n;
  reg                  next_presetn;
  reg                  next_adc_valid;
  reg                  next_adc_strobe;
  reg  [          3:0] next_cmd;
  reg                  next_psel;
  reg                  next_penable;
  reg                  next_pwrite;
  reg  [         19:0] next_paddr;
  reg  [         31:0] next_pwdata;
  reg  [BEAT_BITS-1:0] next_adc_data;
  reg  [         31:0] expected_prdata;
  reg                  expected_pready;
  reg                  expected_pslverr;
  reg                  expected_frame_start;
  reg  [LANE_BITS-1:0] expected_lane_data;

  integer              errors = 0;
  integer              checked = 0;
  integer              lines = 0;
  integer              window_cycles = 0;
  integer              dumping = 0;
  integer              out_of_reset = 0;

  task automatic mismatch(input [8*16-1:0] port);
    errors = errors + 1;
    if (errors <= MAX_REPORTS) begin
      $display("ERROR cycle %0d: %0s differs from the recording", record_cycle, port);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Replay
  // ---------------------------------------------------------------------------
  // At every falling edge the outputs are compared with the recording, then
  // the inputs of the next rising edge are driven, as the recording sampled
  // them.
  integer fd;
  integer fields;
  reg [8*512-1:0] stimulus_file;
  reg [8*512-1:0] vcd_file;

  initial begin
    if (!$value$plusargs("stimulus=%s", stimulus_file)) $fatal(1, "+stimulus=FILE missing");
    if (!$value$plusargs("vcd=%s", vcd_file)) $fatal(1, "+vcd=FILE missing");
    fd = $fopen(stimulus_file, "r");
    if (fd == 0) $fatal(1, "cannot open %0s", stimulus_file);

    forever begin
      fields = $fscanf(fd, "%d %d %d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
                       record_cycle, window, load, next_rst_n, next_presetn, next_adc_valid,
                       next_adc_strobe, next_cmd, next_psel, next_penable, next_pwrite,
                       next_paddr, next_pwdata, next_adc_data, expected_prdata,
                       expected_pready, expected_pslverr, expected_frame_start,
                       expected_lane_data);
      if (fields <= 0) begin
        if (!$feof(fd)) $fatal(1, "unparsed stimulus line after cycle %0d", record_cycle);
        break;
      end
      if (fields != 19) $fatal(1, "stimulus line after cycle %0d has %0d fields", record_cycle,
                               fields);
      lines = lines + 1;
      @(negedge clk);

      // Outputs, every cycle after the first one out of both resets
      if (out_of_reset) begin
        checked = checked + 1;
        if (prdata !== expected_prdata) mismatch("prdata");
        if (pready !== expected_pready) mismatch("pready");
        if (pslverr !== expected_pslverr) mismatch("pslverr");
        if (frame_start !== expected_frame_start) mismatch("frame_start");
        if (lane_data !== expected_lane_data) mismatch("lane_data");
      end
      if (rst_n && presetn) out_of_reset = 1;

      // Activity window
      if (window && !dumping) begin
        $dumpfile(vcd_file);
        $dumpvars(0, u_dut);
        dumping = 1;
      end else if (!window && dumping == 1) begin
        $dumpoff;
        dumping = 2;
      end
      if (window) window_cycles = window_cycles + 1;

      // Calibration tables, loaded once every entry is known
      if (load) begin
`include "btp_replay_loads.svh"
      end

      rst_n          = next_rst_n;
      presetn        = next_presetn;
      adc_valid      = next_adc_valid;
      adc_strobe     = next_adc_strobe;
      {cmd_resync, cmd_test_pulse, cmd_l1a, cmd_bcr} = next_cmd;
      psel           = next_psel;
      penable        = next_penable;
      pwrite         = next_pwrite;
      paddr          = next_paddr;
      pwdata         = next_pwdata;
      adc_data       = next_adc_data;
    end

    if (errors == 0 && checked > 0 && window_cycles > 0 && dumping == 2) begin
      $display("PASS replay: %0d cycles, %0d compared, %0d in the activity window", lines,
               checked, window_cycles);
      $finish;
    end
    $display("FAIL replay: %0d mismatches in %0d cycles compared, %0d window cycles", errors,
             checked, window_cycles);
    $fatal(1);
  end

endmodule
