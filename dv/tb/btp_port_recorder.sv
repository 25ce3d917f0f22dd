// =============================================================================
// btp_port_recorder.sv : port trace of a test for gate-level replay
// =============================================================================

module btp_port_recorder
  import btp_pkg::*;
(
    input logic                            clk,
    input longint unsigned                 cycle,
    input logic                            rst_n,
    input logic                            presetn,
    input logic [              BEAT_W-1:0] adc_data,
    input logic                            adc_valid,
    input logic                            adc_strobe,
    input logic                            cmd_bcr,
    input logic                            cmd_l1a,
    input logic                            cmd_test_pulse,
    input logic                            cmd_resync,
    input logic                            psel,
    input logic                            penable,
    input logic                            pwrite,
    input logic [                    19:0] paddr,
    input logic [                    31:0] pwdata,
    input logic [                    31:0] prdata,
    input logic                            pready,
    input logic                            pslverr,
    input logic [NUM_LANES*LANE_WIDTH-1:0] lane_data,
    input logic                            frame_start
);

  int    fd = 0;
  string file_name;
  bit    window = 1'b0;

  initial begin
    if ($value$plusargs("record=%s", file_name)) begin
      fd = $fopen(file_name, "w");
      if (fd == 0) $fatal(1, "cannot open %s", file_name);
`ifdef BTP_ASAP7
      btp_macro_pkg::record_fd = fd;
`endif
    end
  end

  // Power window, marked by the test
  function automatic void set_window(bit on);
    window = on;
  endfunction

  // One line per falling edge: the inputs of the next rising edge and the
  // outputs after the last one, as the reference model samples them
  always @(negedge clk) begin
    if (fd != 0) begin
      $fdisplay(fd, "C %0d %0d %0d %0d %0d %0d %h %0d %0d %0d %h %h %h %h %0d %0d %0d %h", cycle,
                window, rst_n, presetn, adc_valid, adc_strobe,
                {cmd_resync, cmd_test_pulse, cmd_l1a, cmd_bcr}, psel, penable, pwrite, paddr,
                pwdata, adc_data, prdata, pready, pslverr, frame_start, lane_data);
    end
  end

  final begin
    if (fd != 0) $fclose(fd);
  end

endmodule
