// =============================================================================
// btp_pnr_peak.sv : flat-port layout wrapper of peak and energy
// =============================================================================

module btp_pnr_peak
  import btp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               timing_locked,
    input logic [PHASE_W-1:0] timing_phase,
    input logic [ SLOT_W-1:0] timing_slot,
    input logic               timing_relock,
    input logic               timing_bank,
    input logic [ XING_W-1:0] timing_xing_num,

    input logic [NUM_CHANNELS-1:0][SCALE_W-1:0] cfg_scale,

    input logic                              results_active,
    input logic [    SCHED_W-1:0]            results_sched,
    input logic                              results_next_active,
    input logic [    SCHED_W-1:0]            results_next_sched,
    input logic [     SLOT_W-1:0]            results_slot,
    input logic [NUM_ENGINES-1:0]            results_valid,
    input logic [NUM_ENGINES-1:0][FIR_W-1:0] results_value,
    input logic [NUM_ENGINES-1:0]            results_sat,

    output logic                                  energies_active,
    output logic [     SCHED_W-1:0]               energies_sched,
    output logic [      SLOT_W-1:0]               energies_slot,
    output logic [ENERGY_PORTS-1:0]               energies_we,
    output logic [ENERGY_PORTS-1:0][CH_IDX_W-1:0] energies_channel,
    output logic [ENERGY_PORTS-1:0][ENERGY_W-1:0] energies_energy,
    output logic [ENERGY_PORTS-1:0]               energies_sat,
    output logic [ENERGY_PORTS-1:0]               energies_warm,
    output logic [ENERGY_PORTS-1:0][   SPY_W-1:0] energies_spy_even,
    output logic [ENERGY_PORTS-1:0][   SPY_W-1:0] energies_spy_odd,
    output logic [ENERGY_PORTS-1:0]               energies_nonzero,

    input  logic                      lut_access_req,
    input  logic                      lut_access_write,
    input  logic [LUT_MEM_ADDR_W-1:0] lut_access_addr,
    input  logic [    LUT_WORD_W-1:0] lut_access_wdata,
    output logic                      lut_access_ack,
    output logic                      lut_access_error,
    output logic [    LUT_WORD_W-1:0] lut_access_rdata
);

  btp_timing_if timing ();
  btp_cfg_if cfg ();
  btp_fir_if results ();
  btp_energy_if energies ();
  btp_mem_if #(
      .ADDR_W(LUT_MEM_ADDR_W),
      .DATA_W(LUT_WORD_W)
  ) lut_access ();

  // ---------------------------------------------------------------------------
  // Interface fields and ports
  // ---------------------------------------------------------------------------
  assign timing.locked       = timing_locked;
  assign timing.phase        = timing_phase;
  assign timing.slot         = timing_slot;
  assign timing.relock       = timing_relock;
  assign timing.bank         = timing_bank;
  assign timing.xing_num     = timing_xing_num;

  assign cfg.scale           = cfg_scale;

  assign results.active      = results_active;
  assign results.sched       = results_sched;
  assign results.next_active = results_next_active;
  assign results.next_sched  = results_next_sched;
  assign results.slot        = results_slot;
  assign results.valid       = results_valid;
  assign results.value       = results_value;
  assign results.sat         = results_sat;

  assign energies_active     = energies.active;
  assign energies_sched      = energies.sched;
  assign energies_slot       = energies.slot;
  assign energies_we         = energies.we;
  assign energies_channel    = energies.channel;
  assign energies_energy     = energies.energy;
  assign energies_sat        = energies.sat;
  assign energies_warm       = energies.warm;
  assign energies_spy_even   = energies.spy_even;
  assign energies_spy_odd    = energies.spy_odd;
  assign energies_nonzero    = energies.nonzero;

  assign lut_access.req      = lut_access_req;
  assign lut_access.write    = lut_access_write;
  assign lut_access.addr     = lut_access_addr;
  assign lut_access.wdata    = lut_access_wdata;
  assign lut_access_ack      = lut_access.ack;
  assign lut_access_error    = lut_access.error;
  assign lut_access_rdata    = lut_access.rdata;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  btp_peak_energy u_unit (
      .clk       (clk),
      .rst_n     (rst_n),
      .timing    (timing.unit),
      .cfg       (cfg.peak),
      .results   (results.sink),
      .energies  (energies.source),
      .lut_access(lut_access.slave)
  );

endmodule
