// =============================================================================
// btp_crc16.sv : parallel CRC-16 update over one data word
// =============================================================================

module btp_crc16 #(
    parameter int unsigned DATA_W = 64
) (
    input  logic [btp_pkg::CRC_W-1:0] crc_in,
    input  logic [        DATA_W-1:0] data,
    output logic [btp_pkg::CRC_W-1:0] crc_out
);
  import btp_pkg::*;

  // Unrolled MSB-first shift register, which flattens into one XOR tree
  always_comb begin
    logic [CRC_W-1:0] crc;
    logic             feedback;

    crc = crc_in;
    for (int index = DATA_W - 1; index >= 0; index--) begin
      feedback = crc[CRC_W-1] ^ data[index];
      crc      = {crc[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
    end
    crc_out = crc;
  end

endmodule
