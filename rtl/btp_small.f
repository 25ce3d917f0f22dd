+define+BTP_SMALL
rtl/btp_pkg.sv
rtl/if/btp_timing_if.sv
rtl/if/btp_cfg_if.sv
rtl/if/btp_sample_if.sv
rtl/if/btp_fir_if.sv
rtl/if/btp_energy_if.sv
rtl/if/btp_frame_if.sv
rtl/if/btp_mem_if.sv
rtl/if/btp_raw_if.sv
rtl/if/btp_hist_if.sv
rtl/if/btp_slot_if.sv
rtl/if/btp_raw_ctrl_if.sv
rtl/if/btp_play_if.sv
rtl/lib/btp_clock_gate.sv
rtl/lib/btp_lockup_latch.sv
rtl/lib/btp_regfile.sv
rtl/lib/btp_sram_sp.sv
rtl/lib/btp_tmr_copy.sv
rtl/lib/btp_tmr_reg.sv
rtl/lib/btp_mem_reply.sv
rtl/ingress/btp_playback.sv
rtl/ingress/btp_test_memory.sv
rtl/ingress/btp_ingress_front.sv
rtl/ingress/btp_ingress_lane.sv
rtl/ingress/btp_ingress.sv
rtl/fir/btp_fir_window.sv
rtl/fir/btp_fir_engine.sv
rtl/fir/btp_fir_feed.sv
rtl/fir/btp_fir_array.sv
rtl/peak/btp_peak_energy.sv
rtl/history/btp_raw_history.sv
rtl/history/btp_spy_history.sv
rtl/history/btp_history.sv
rtl/readout/btp_event_queue.sv
rtl/readout/btp_copy_engine.sv
rtl/readout/btp_slot_drain.sv
rtl/readout/btp_slot_packer.sv
rtl/readout/btp_slot_buffer.sv
rtl/readout/btp_readout.sv
rtl/framer/btp_crc16.sv
rtl/framer/btp_prbs31.sv
rtl/framer/btp_energy_store.sv
rtl/framer/btp_lane_tx.sv
rtl/framer/btp_framer.sv
rtl/control/btp_ctrl_mem_port.sv
rtl/control/btp_ctrl_windows.sv
rtl/control/btp_ctrl_apb.sv
rtl/control/btp_ctrl_regs.sv
rtl/control/btp_ctrl_tile.sv
rtl/control/btp_status_regs.sv
rtl/control/btp_xing_timer.sv
rtl/control/btp_control.sv
rtl/btp_top.sv
