+incdir+rtl/include
rtl/tech/bdf_clock_gate.v
rtl/tech/bdf_sync.v
rtl/tech/bdf_reset_sync.v
rtl/tech/bdf_ram_1p.v
rtl/bdf_apb_slave.v
rtl/bdf_regfile.v
rtl/bdf_regfile_sessions.v
rtl/bdf_regfile_tables.v
rtl/bdf_regfile_results.v
rtl/bdf_regfile_golden.v
rtl/bdf_regfile_mem.v
rtl/bdf_regfile_stream.v
rtl/bdf_regfile_throttle.v
rtl/bdf_seq.v
rtl/bdf_seq_check.v
rtl/bdf_seq_session.v
rtl/bdf_seq_rerun.v
rtl/bdf_shift_ctrl.v
rtl/bdf_occ.v
rtl/bdf_tp_ctrl.v
rtl/bdf_mbist_ctrl.v
rtl/bdf_prpg.v
rtl/bdf_phase_shifter.v
rtl/bdf_scan_in.v
rtl/bdf_bypass.v
rtl/bdf_xmask.v
rtl/bdf_compactor.v
rtl/bdf_misr.v
rtl/bdf_diag.v
rtl/bdf_tap.v
rtl/bdf_ijtag.v
rtl/bdf_jtag_bridge.v
rtl/bdf_jtag_bridge_tck.v
rtl/bdf_jtag_bridge_clk.v
rtl/bdf_async_fifo.v
rtl/bdf_ssn_node.v
rtl/bdf_ssn_link.v
rtl/bdf_ssn.v
rtl/bdf_throttle.v
rtl/bdf_lbist_top.v
