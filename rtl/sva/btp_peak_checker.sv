// =============================================================================
// btp_peak_checker.sv : bound assertions for btp_peak_energy
// =============================================================================

module btp_peak_checker
  import btp_pkg::*;
#(
    parameter int unsigned CH_W   = 6,
    parameter int unsigned WORD_W = 11
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      results_active,
    input logic [       SCHED_W-1:0]                 results_sched,
    input logic                                      results_next_active,
    input logic [       SCHED_W-1:0]                 results_next_sched,
    input logic [        SLOT_W-1:0]                 results_slot,
    input logic [   NUM_ENGINES-1:0]                 results_valid,
    input logic                                      energies_active,
    input logic [       SCHED_W-1:0]                 energies_sched,
    input logic [        SLOT_W-1:0]                 energies_slot,
    input logic [  ENERGY_PORTS-1:0]                 energies_we,
    input logic [  ENERGY_PORTS-1:0][  CH_IDX_W-1:0] energies_channel,
    input logic [  ENERGY_PORTS-1:0][  ENERGY_W-1:0] energies_energy,
    input logic [  ENERGY_PORTS-1:0]                 energies_sat,
    input logic [  ENERGY_PORTS-1:0]                 energies_warm,
    input logic                                      lut_req,
    input logic                                      lut_write,
    input logic [LUT_MEM_ADDR_W-1:0]                 lut_addr,
    input logic [    LUT_WORD_W-1:0]                 lut_wdata,
    input logic                                      lut_ack,
    input logic [  ENERGY_PORTS-1:0]                 address_complete,
    input logic [  ENERGY_PORTS-1:0][      CH_W-1:0] address_channel,
    input logic [  ENERGY_PORTS-1:0][LUT_ADDR_W-1:0] address_entry,
    input logic [  ENERGY_PORTS-1:0]                 address_enabled,
    input logic [  ENERGY_PORTS-1:0]                 port_read,
    input logic [  ENERGY_PORTS-1:0]                 port_warm,
    input logic [  ENERGY_PORTS-1:0][  ENERGY_W-1:0] lookup_data,
    input logic [     LUT_BANKS-1:0]                 chain_read,
    input logic [     LUT_BANKS-1:0][    WORD_W-1:0] chain_word,
    input logic [     LUT_BANKS-1:0][LUT_WORD_W-1:0] bank_data,
    input logic [     LUT_BANKS-1:0]                 access_grant,
    input logic [  NUM_CHANNELS-1:0]                 channel_hit,
    input logic                                      state_relock,
    input logic [  NUM_CHANNELS-1:0]                 state_used,
    input logic [  NUM_CHANNELS-1:0][  WARMUP_W-1:0] state_warmup
);

  localparam int unsigned PORTS = ENERGY_PORTS;
  localparam int unsigned LAST_SCHED = SCHED_CYCLES - 1;
  localparam int unsigned ACK_BOUND = 12;
  localparam int unsigned WAIT_W = 5;
  localparam int unsigned BANK_W = $clog2(LUT_BANKS);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Reference tags
  // ---------------------------------------------------------------------------
  logic [          PEAK_PIPE-1:0]              tag_active_q;
  logic [          PEAK_PIPE-1:0][SCHED_W-1:0] tag_sched_q;
  logic [          PEAK_PIPE-1:0][ SLOT_W-1:0] tag_slot_q;
  logic [$clog2(PEAK_PIPE+1)-1:0]              since_reset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_active_q  <= '0;
      tag_sched_q   <= '0;
      tag_slot_q    <= '0;
      since_reset_q <= '0;
    end else begin
      tag_active_q[0] <= results_active;
      tag_sched_q[0]  <= results_sched;
      tag_slot_q[0]   <= results_slot;
      for (int unsigned stage = 1; stage < PEAK_PIPE; stage++) begin
        tag_active_q[stage] <= tag_active_q[stage-1];
        tag_sched_q[stage]  <= tag_sched_q[stage-1];
        tag_slot_q[stage]   <= tag_slot_q[stage-1];
      end
      if (32'(since_reset_q) < PEAK_PIPE) begin
        since_reset_q <= since_reset_q + 1'b1;
      end
    end
  end

  a_active_follows :
  assert property (
    (32'(since_reset_q) == PEAK_PIPE) |-> (energies_active == tag_active_q[PEAK_PIPE-1])
  );

  a_tags_follow :
  assert property (
    energies_active && (32'(since_reset_q) == PEAK_PIPE) |->
      (energies_sched == tag_sched_q[PEAK_PIPE-1]) && (energies_slot == tag_slot_q[PEAK_PIPE-1])
  );

  a_known_control :
  assert property (!$isunknown({energies_active, energies_we, lut_ack, chain_read, access_grant}));

  // ---------------------------------------------------------------------------
  // Next-cycle tags of the buffer read
  // ---------------------------------------------------------------------------
  logic               lead_active_q;
  logic [SCHED_W-1:0] lead_sched_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_active_q <= 1'b0;
      lead_sched_q  <= '0;
    end else begin
      lead_active_q <= results_next_active;
      lead_sched_q  <= results_next_sched;
    end
  end

  a_next_tags_lead :
  assert property (
    (results_active == lead_active_q) && (!results_active || (results_sched == lead_sched_q))
  );

  a_next_row_not_written :
  assert property (results_active && results_next_active |-> (results_next_sched != results_sched));

  a_writes_need_active :
  assert property ((energies_we != '0) |-> energies_active);

  // ---------------------------------------------------------------------------
  // Both halves of a channel carry the same enable
  // ---------------------------------------------------------------------------
  logic                   last_active_q;
  logic [    SCHED_W-1:0] last_sched_q;
  logic [NUM_ENGINES-1:0] last_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_active_q <= 1'b0;
      last_sched_q  <= '0;
      last_valid_q  <= '0;
    end else begin
      last_active_q <= results_active;
      last_sched_q  <= results_sched;
      last_valid_q  <= results_valid;
    end
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    logic odd_job;

    assign odd_job = ((NUM_ENGINES * 32'(results_sched) + engine) % 2) == 1;

    if (engine > 0) begin : g_same_cycle
      a_halves_agree :
      assert property (
        results_active && odd_job |-> (results_valid[engine] == results_valid[engine-1])
      );
    end else begin : g_previous_cycle
      a_halves_agree :
      assert property (
        results_active && odd_job && last_active_q && (results_sched == last_sched_q + 1'b1) |->
          (results_valid[engine] == last_valid_q[NUM_ENGINES-1])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Every channel written once per crossing
  // ---------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0] written_q;
  logic [NUM_CHANNELS-1:0] written_before;
  logic [NUM_CHANNELS-1:0] written_now;
  logic                    rewrite;
  logic                    unbroken_q;
  logic                    unbroken;

  always_comb begin
    written_before = (energies_active && (energies_sched == '0)) ? '0 : written_q;
    written_now    = written_before;
    rewrite        = 1'b0;
    for (int unsigned port = 0; port < PORTS; port++) begin
      if (energies_we[port]) begin
        if (written_now[energies_channel[port][CH_W-1:0]]) begin
          rewrite = 1'b1;
        end
        written_now[energies_channel[port][CH_W-1:0]] = 1'b1;
      end
    end
  end

  // A crossing is complete only if its schedule cycles came back to back,
  // which a re-lock can break.
  logic               out_active_q;
  logic [SCHED_W-1:0] out_sched_q;

  assign unbroken = energies_active
                 && ((energies_sched == '0)
                  || (unbroken_q && out_active_q && (energies_sched == out_sched_q + 1'b1)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q    <= '0;
      unbroken_q   <= 1'b0;
      out_active_q <= 1'b0;
      out_sched_q  <= '0;
    end else begin
      written_q    <= written_now;
      unbroken_q   <= unbroken;
      out_active_q <= energies_active;
      out_sched_q  <= energies_sched;
    end
  end

  a_written_once :
  assert property (!rewrite);

  a_every_channel_written :
  assert property (unbroken && (32'(energies_sched) == LAST_SCHED) |-> (written_now == '1));

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    a_channel_exists :
    assert property (energies_we[port] |-> (32'(energies_channel[port]) < NUM_CHANNELS));

    // Job 2c+1 of the written channel ran on engine 2p or 2p+1
    a_channel_of_port :
    assert property (
      energies_we[port] |->
        ((HALVES * 32'(energies_channel[port]) + 1) / NUM_ENGINES == 32'(energies_sched))
        && (((HALVES * 32'(energies_channel[port]) + 1) % NUM_ENGINES) / 2 == port)
    );

    a_warm_gives_zero :
    assert property (
      energies_we[port] && energies_warm[port] |->
        (energies_energy[port] == '0) && !energies_sat[port]
    );

    a_sat_gives_max :
    assert property (energies_we[port] && energies_sat[port] |-> (energies_energy[port] == '1));

    a_read_needs_enabled :
    assert property (
      port_read[port] |-> address_complete[port] && address_enabled[port] && !port_warm[port]
    );
  end

  // ---------------------------------------------------------------------------
  // LUT banks
  // ---------------------------------------------------------------------------
  for (genvar bank = 0; bank < LUT_BANKS; bank++) begin : g_bank
    logic [PORTS-1:0] bank_reads;
    logic [PORTS-1:0] bank_completions;

    always_comb begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        bank_completions[port] = address_complete[port]
                              && (32'(address_channel[port]) % LUT_BANKS == bank);
        bank_reads[port] = port_read[port] && bank_completions[port];
      end
    end

    a_one_chain_read :
    assert property ($onehot0(bank_reads));

    a_completions_split :
    assert property ($onehot0(bank_completions));

    a_chain_priority :
    assert property (!(chain_read[bank] && access_grant[bank]));

    a_chain_read_matches :
    assert property (chain_read[bank] == (bank_reads != '0));

    // The read word holds the entry of the reading channel
    for (genvar port = 0; port < PORTS; port++) begin : g_reader
      a_chain_word :
      assert property (
        bank_reads[port] |->
          (chain_word[bank] == {address_channel[port][CH_W-1:BANK_W],
                                address_entry[port][LUT_ADDR_W-1:LUT_SEL_W]})
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Entry select in the read word
  // ---------------------------------------------------------------------------
  logic [PORTS-1:0]                read_q;
  logic [PORTS-1:0][   BANK_W-1:0] read_bank_q;
  logic [PORTS-1:0][LUT_SEL_W-1:0] read_entry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= '0;
    end else begin
      read_q <= port_read;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      read_bank_q[port]  <= BANK_W'(32'(address_channel[port]) % LUT_BANKS);
      read_entry_q[port] <= address_entry[port][LUT_SEL_W-1:0];
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_select
    a_entry_of_word :
    assert property (
      read_q[port] |->
        (lookup_data[port] == bank_data[read_bank_q[port]][ENERGY_W*read_entry_q[port]+:ENERGY_W])
    );
  end

  // ---------------------------------------------------------------------------
  // LUT access handshake
  // ---------------------------------------------------------------------------
  logic [WAIT_W-1:0] wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!lut_req || lut_ack) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  a_request_held :
  assert property (lut_req && !lut_ack |=> lut_req && $stable(
      lut_write
  ) && $stable(
      lut_addr
  ) && $stable(
      lut_wdata
  ));

  a_request_dropped :
  assert property (lut_ack |=> !lut_req);

  a_ack_needs_request :
  assert property (lut_ack |-> lut_req);

  a_ack_one_cycle :
  assert property (lut_ack |=> !lut_ack);

  a_ack_in_time :
  assert property (lut_req && !lut_ack |-> (32'(wait_q) < ACK_BOUND));

  a_ack_after_access :
  assert property (lut_ack |-> $past(access_grant != '0));

  a_access_once :
  assert property ((access_grant != '0) |=> (access_grant == '0));

  a_access_in_bank :
  assert property ((access_grant != '0) |-> $onehot(
      access_grant
  ) && access_grant[32'(lut_addr[LUT_WORD_ADDR_W+:BANK_W])]);

  // ---------------------------------------------------------------------------
  // Channel state gating
  // ---------------------------------------------------------------------------
  // USED and the warm-up count change only at the channel's completion or a
  // re-lock, the only cycles in which their clock gate opens.
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_state
    a_state_holds :
    assert property (!channel_hit[channel] && !state_relock |=> $stable(
        {state_used[channel], state_warmup[channel]}
    ));
  end

endmodule

bind btp_peak_energy btp_peak_checker #(
    .CH_W  (CH_W),
    .WORD_W(WORD_W)
) u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .results_active     (results.active),
    .results_sched      (results.sched),
    .results_next_active(results.next_active),
    .results_next_sched (results.next_sched),
    .results_slot       (results.slot),
    .results_valid      (results.valid),
    .energies_active    (energies.active),
    .energies_sched     (energies.sched),
    .energies_slot      (energies.slot),
    .energies_we        (energies.we),
    .energies_channel   (energies.channel),
    .energies_energy    (energies.energy),
    .energies_sat       (energies.sat),
    .energies_warm      (energies.warm),
    .lut_req            (lut_access.req),
    .lut_write          (lut_access.write),
    .lut_addr           (lut_access.addr),
    .lut_wdata          (lut_access.wdata),
    .lut_ack            (lut_access.ack),
    .address_complete   (stage_complete[STAGE_ADDRESS]),
    .address_channel    (stage_channel[STAGE_ADDRESS]),
    .address_entry      (address_entry),
    .address_enabled    (address_enabled),
    .port_read          (port_read),
    .port_warm          (port_warm),
    .lookup_data        (lookup_data),
    .chain_read         (chain_read),
    .chain_word         (chain_word),
    .bank_data          (bank_data),
    .access_grant       (access_grant),
    .channel_hit        (channel_hit),
    .state_relock       (relock_q[STAGE_ADDRESS]),
    .state_used         (used_q),
    .state_warmup       (warmup_q)
);
