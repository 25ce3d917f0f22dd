// =============================================================================
// btp_netlist_ports.svh : ports and instance of the netlist under test
// =============================================================================

`ifdef BTP_SMALL
  localparam integer LANE_BITS = 2 * 32;
`else
  localparam integer LANE_BITS = 3 * 64;
`endif
  localparam integer BEAT_BITS = 384;

  reg                  rst_n = 1'b0;
  reg                  presetn = 1'b0;
  reg  [BEAT_BITS-1:0] adc_data = '0;
  reg                  adc_valid = 1'b0;
  reg                  adc_strobe = 1'b0;
  reg                  cmd_bcr = 1'b0;
  reg                  cmd_l1a = 1'b0;
  reg                  cmd_test_pulse = 1'b0;
  reg                  cmd_resync = 1'b0;
  reg                  psel = 1'b0;
  reg                  penable = 1'b0;
  reg                  pwrite = 1'b0;
  reg  [         19:0] paddr = '0;
  reg  [         31:0] pwdata = '0;
  wire [         31:0] prdata;
  wire                 pready;
  wire                 pslverr;
  wire [LANE_BITS-1:0] lane_data;
  wire                 frame_start;

  btp_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .presetn       (presetn),
      .adc_data      (adc_data),
      .adc_valid     (adc_valid),
      .adc_strobe    (adc_strobe),
      .cmd_bcr       (cmd_bcr),
      .cmd_l1a       (cmd_l1a),
      .cmd_test_pulse(cmd_test_pulse),
      .cmd_resync    (cmd_resync),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .lane_data     (lane_data),
      .frame_start   (frame_start)
  );
