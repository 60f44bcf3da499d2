rtl/sva/bdf_top_checker.sv
rtl/sva/bdf_apb_checker.sv
rtl/sva/bdf_seq_checker.sv
rtl/sva/bdf_occ_checker.sv
rtl/sva/bdf_shift_checker.sv
rtl/sva/bdf_thr_checker.sv
rtl/sva/bdf_misr_checker.sv
rtl/sva/bdf_scan_in_checker.sv
rtl/sva/bdf_bypass_checker.sv
rtl/sva/bdf_tap_checker.sv
rtl/sva/bdf_xmask_checker.sv
rtl/sva/bdf_diag_checker.sv
rtl/sva/bdf_gate_checker.sv
rtl/sva/bdf_lock_checker.sv
rtl/sva/bdf_answer_checker.sv
rtl/sva/bdf_compactor_checker.sv
rtl/sva/bdf_exit_checker.sv
rtl/sva/bdf_bridge_checker.sv
rtl/sva/bdf_seq_cover.sv
rtl/sva/bdf_top_cover.sv
rtl/sva/bdf_domain_checker.sv
rtl/sva/bdf_domain_cover.sv
rtl/sva/bdf_mbist_collar_checker.sv
rtl/sva/bdf_mbist_collar_bind.sv
rtl/sva/bdf_mbist_bus_checker.sv
rtl/sva/bdf_mbist_ctrl_bind.sv
rtl/sva/bdf_mbist_cover.sv
rtl/sva/bdf_mbist_collar_cover.sv
rtl/sva/bdf_mbist_cover_bind.sv
rtl/sva/bdf_async_fifo_checker.sv
rtl/sva/bdf_ssn_checker.sv
rtl/sva/bdf_ssn_cover.sv
rtl/sva/bdf_ssn_bind.sv
rtl/sva/bdf_bind.sv
