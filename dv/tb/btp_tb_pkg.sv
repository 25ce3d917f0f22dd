// =============================================================================
// btp_tb_pkg.sv : testbench types shared by environment, model, tests
// =============================================================================

package btp_tb_pkg;
  import btp_pkg::*;

  // ---------------------------------------------------------------------------
  // Per-cycle samples
  // ---------------------------------------------------------------------------
  typedef struct {
    bit                rst_n;
    bit                presetn;
    logic [BEAT_W-1:0] adc_data;
    bit                adc_valid;
    bit                adc_strobe;
    bit                cmd_bcr;
    bit                cmd_l1a;
    bit                cmd_test_pulse;
    bit                cmd_resync;
    bit                apb_setup;       // psel && !penable
    bit                apb_done;        // psel && penable && pready
    bit                apb_write;
    logic [19:0]       apb_addr;
    logic [31:0]       apb_wdata;
    logic [31:0]       apb_rdata;
    bit                apb_slverr;
  } btp_port_sample_t;

  typedef struct {
    bit                              frame_start;
    logic [NUM_LANES*LANE_WIDTH-1:0] lane_data;
  } btp_lane_sample_t;

  // ---------------------------------------------------------------------------
  // Decoded frame
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned       cycle;
    int unsigned           lane;
    logic [HEADER_W-1:0]   header;
    logic [ENERGY_W-1:0]   energy[NUM_CHANNELS];
    logic [RAW_SLOT_W-1:0] raw;
    bit                    crc_ok;
  } btp_frame_t;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  typedef struct {logic [ADC_W-1:0] sample[NUM_CHANNELS][SAMPLES_PER_CH];} btp_xing_data_t;

  typedef enum {
    CMD_BCR,
    CMD_L1A,
    CMD_TEST_PULSE,
    CMD_RESYNC
  } cmd_e;

endpackage
