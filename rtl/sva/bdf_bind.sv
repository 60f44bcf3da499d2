// Checker bindings for simulation

bind bdf_lbist_top bdf_top_checker #(
    .NUM_DOMAINS     (NUM_DOMAINS),
    .NUM_CHANNELS    (NUM_CHANNELS),
    .NUM_MEMS        (NUM_MEMS),
    .MBIST_ADDR_WIDTH(MBIST_ADDR_WIDTH),
    .TP_CTRL_BITS    (TP_CTRL_BITS),
    .TP_OBS_BITS     (TP_OBS_BITS)
) u_top_checker (
    .clk(clk),
    .rst_n(rst_sync_n),
    .cut_test_mode(cut_test_mode),
    .cut_se(cut_se),
    .chan_out(chan_out),
    .chan_strobe(chan_strobe),
    .rst_req(rst_req),
    .rst_ack(rst_ack),
    .cut_tp_ctrl_en(cut_tp_ctrl_en),
    .cut_tp_obs_en(cut_tp_obs_en),
    .mb_active(mb_active),
    .mbist_cmd_op(mbist_cmd_op),
    .mbist_cmd_addr(mbist_cmd_addr),
    .mbist_cmd_data(mbist_cmd_data),
    .mbist_cmd_background(mbist_cmd_background),
    .mbist_cmd_element(mbist_cmd_element),
    .mbist_cmd_pass(mbist_cmd_pass),
    .mbist_cmd_repair(mbist_cmd_repair),
    .mbist_mem_sel(mbist_mem_sel),
    .mbist_chain_si(mbist_chain_si),
    .ssn_stream(ssn_stream),
    .rf_ssn_node_en(rf_ssn_node_en),
    .rf_ssn_rx_en(rf_ssn_rx_en),
    .rf_ssn_tx_en(rf_ssn_tx_en),
    .rf_ssn_packet_m1(rf_ssn_packet_m1),
    .rf_ssn_offset(rf_ssn_offset),
    .cut_domain_test(cut_domain_test),
    .seq_busy(seq_busy),
    .seq_evt_hs_timeout(seq_evt_hs_timeout)
);

bind bdf_lbist_top bdf_apb_checker #(
    .CPU_IN_CUT(CPU_IN_CUT)
) u_apb_checker (
    .clk(clk),
    .rst_n(rst_sync_n),
    .PSEL(PSEL),
    .PENABLE(PENABLE),
    .PWRITE(PWRITE),
    .PADDR(PADDR),
    .PWDATA(PWDATA),
    .PSTRB(PSTRB),
    .PREADY(PREADY),
    .PRDATA(PRDATA),
    .PSLVERR(PSLVERR),
    .seq_test_mode(seq_test_mode)
);

bind bdf_seq bdf_seq_checker #(.NUM_DOMAINS(NUM_DOMAINS)) u_seq_checker (.*);

bind bdf_lbist_top bdf_occ_checker #(
    .NUM_DOMAINS  (NUM_DOMAINS),
    .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
    .NUM_CHAINS   (NUM_CHAINS),
    .NUM_CHANNELS (NUM_CHANNELS),
    .DOMAIN_CHAIN_LEN(DOMAIN_CHAIN_LEN)
) u_occ_checker (
    .clk(clk),
    .rst_n(rst_sync_n),
    .seq_gates_open(seq_gates_open),
    .seq_scope(seq_scope),
    .seq_scope_domain(seq_scope_domain),
    .seq_div_sel(seq_div_sel),
    .seq_se_pre(seq_se_pre),
    .seq_nslot(seq_nslot),
    .seq_domains(seq_domains),
    .seq_pulse_count(seq_pulse_count),
    .seq_pulse_start(seq_pulse_start),
    .shift_load_start(shift_load_start),
    .shift_raw_first(shift_raw_first),
    .shift_window_w0(shift_window_w0),
    .shift_cut(shift_cut),
    .ssn_stream(ssn_stream),
    .shift_load_wait(u_shift_ctrl.shift_load_wait),
    .shift_raw_wait(u_shift_ctrl.shift_raw_wait),
    .shift_thr_wait(shift_thr_wait),
    .mb_domains_run(mb_domains_run),
    .occ_enable(u_occ.occ_enable_q)
);

bind bdf_lbist_top bdf_thr_checker #(
    .NUM_DOMAINS(NUM_DOMAINS)
) u_thr_checker (
    .clk(clk),
    .rst_n(rst_sync_n),
    .seq_throttle(seq_throttle),
    .seq_mode(seq_mode),
    .seq_state(seq_state),
    .seq_abort(seq_abort),
    .seq_abort_source(seq_abort_source),
    .seq_evt_cfg_error(seq_evt_cfg_error),
    .seq_cfg_code(seq_cfg_code),
    .seq_domain_test(seq_domain_test),
    .thr_level(thr_level),
    .shift_pulse_early(shift_pulse_early),
    .shift_slice(shift_slice),
    .shift_slice_first(shift_slice_first),
    .shift_capture_valid(shift_capture_valid),
    .shift_thr_wait(shift_thr_wait),
    .shift_state(u_shift_ctrl.shift_state_q),
    .shift_last_point(u_shift_ctrl.shift_last_point),
    .cut_se(cut_se),
    .occ_enable(u_occ.occ_enable_q)
);

bind bdf_lbist_top bdf_shift_checker #(
    .NUM_DOMAINS  (NUM_DOMAINS),
    .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
    .NUM_CHAINS   (NUM_CHAINS),
    .NUM_CHANNELS (NUM_CHANNELS),
    .DOMAIN_CHAIN_LEN(DOMAIN_CHAIN_LEN)
) u_shift_checker (
    .clk(clk),
    .rst_n(rst_sync_n),
    .seq_sess_start(seq_sess_start),
    .seq_scan_on(seq_scan_on),
    .seq_scope(seq_scope),
    .seq_scope_domain(seq_scope_domain),
    .seq_div_sel(seq_div_sel),
    .seq_se_pre(seq_se_pre),
    .seq_se_post(seq_se_post),
    .seq_nslot(seq_nslot),
    .seq_window(seq_window),
    .seq_domains(seq_domains),
    .seq_mode(seq_mode),
    .seq_init(seq_init),
    .mb_active(mb_active),
    .cut_se(cut_se),
    .chan_strobe(shift_chan_strobe),
    .shift_pulse_early(shift_pulse_early),
    .shift_capture_valid(shift_capture_valid),
    .shift_slice(shift_slice),
    .shift_lead_w0(shift_lead_w0),
    .shift_window_w0(shift_window_w0),
    .shift_tail_w0(shift_tail_w0),
    .shift_load_start(shift_load_start),
    .shift_done(shift_done),
    .shift_topup_clear(shift_topup_clear),
    .shift_topup_inject(shift_topup_inject),
    .shift_raw_slice(shift_raw_slice),
    .shift_raw_first(shift_raw_first),
    .shift_raw_end(shift_raw_end),
    .seq_abort(seq_abort),
    .ssn_stream(ssn_stream),
    .ssn_rx_ok(ssn_rx_ok),
    .ssn_tx_ok(ssn_tx_ok),
    .shift_rx_take(shift_rx_take),
    .shift_tx_push(shift_tx_push),
    .shift_cut(shift_cut),
    .shift_load_wait(u_shift_ctrl.shift_load_wait),
    .shift_init_wait(u_shift_ctrl.shift_init_wait),
    .shift_raw_wait(u_shift_ctrl.shift_raw_wait),
    .shift_thr_wait(shift_thr_wait)
);

bind bdf_lbist_top bdf_misr_checker #(
    .MISR_WIDTH(MISR_WIDTH)
) u_misr_checker (
    .clk(clk),
    .rst_n(rst_sync_n),
    .seq_sess_start(seq_sess_start),
    .seq_interval_end(seq_interval_end),
    .shift_window_w0(shift_window_w0),
    .shift_tail_w0(shift_tail_w0),
    .diag_misr_clear(diag_misr_clear),
    .cmp_misr_in(cmp_misr_in),
    .cmp_misr_valid(cmp_misr_valid),
    .misr_state(misr_state)
);

bind bdf_lbist_top bdf_scan_in_checker #(
    .NUM_CHAINS(NUM_CHAINS)
) u_scan_in_checker (
    .clk(clk),
    .rst_n(rst_sync_n),
    .ps_bits(ps_bits),
    .shift_slice(shift_slice),
    .shift_slice_first(shift_slice_first),
    .shift_raw_slice(shift_raw_slice),
    .cut_si(cut_si)
);

bind bdf_lbist_top bdf_bypass_checker #(
    .NUM_CHAINS   (NUM_CHAINS),
    .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
    .NUM_CHANNELS (NUM_CHANNELS),
    .PRPG_WIDTH   (PRPG_WIDTH),
    .MISR_WIDTH   (MISR_WIDTH)
) u_bypass_checker (
    .clk(clk),
    .rst_n(rst_sync_n),
    .seq_mode(seq_mode),
    .seq_div_sel(seq_div_sel),
    .shift_slice(shift_slice),
    .shift_raw_slice(shift_raw_slice),
    .shift_raw_first(shift_raw_first),
    .shift_raw_end(shift_raw_end),
    .shift_done(shift_done),
    .ssn_stream(ssn_stream),
    .shift_raw_wait(u_shift_ctrl.shift_raw_wait),
    .chan_strobe(shift_chan_strobe),
    .chan_out(bypass_chan_out),
    .prpg_ring(prpg_ring),
    .prpg_toggle(prpg_toggle),
    .cmp_misr_valid(cmp_misr_valid),
    .diag_misr_clear(diag_misr_clear),
    .misr_state(misr_state)
);

bind bdf_lbist_top bdf_tap_checker u_tap_checker (
    .tck(tck),
    .trst_n(trst_n),
    .tms(tms),
    .tap_state(tap_state),
    .tap_reset_tck(tap_reset_tck),
    .tdo_en(tdo_en),
    .tap_ir(u_tap.tap_ir_q),
    .tap_ir_shift(u_tap.tap_ir_shift_q),
    .ijtag_open({
      u_ijtag.g_sib[9].ijtag_open_q,
      u_ijtag.g_sib[8].ijtag_open_q,
      u_ijtag.g_sib[7].ijtag_open_q,
      u_ijtag.g_sib[6].ijtag_open_q,
      u_ijtag.g_sib[5].ijtag_open_q,
      u_ijtag.g_sib[4].ijtag_open_q,
      u_ijtag.g_sib[3].ijtag_open_q,
      u_ijtag.g_sib[2].ijtag_open_q,
      u_ijtag.g_sib[1].ijtag_open_q,
      u_ijtag.g_sib[0].ijtag_open_q
    }),
    .ijtag_busy(ijtag_busy),
    .bridge_tck_req(u_jtag_bridge.bridge_tck_req),
    .bridge_tck_write(u_jtag_bridge.bridge_tck_write),
    .bridge_tck_addr(u_jtag_bridge.bridge_tck_addr),
    .bridge_tck_wdata(u_jtag_bridge.bridge_tck_wdata),
    .bridge_tck_ack_sync(u_jtag_bridge.u_bridge_tck.bridge_ack_sync),
    .clk(clk),
    .rst_n(rst_sync_n),
    .bridge_clk_req_sync(u_jtag_bridge.u_bridge_clk.bridge_req_sync),
    .bridge_clk_ack(u_jtag_bridge.bridge_clk_ack),
    .bridge_clk_rdata(u_jtag_bridge.bridge_clk_rdata),
    .bridge_clk_error(u_jtag_bridge.bridge_clk_error),
    .bridge_req_valid(bridge_req_valid),
    .bridge_req_write(bridge_req_write),
    .bridge_req_addr(bridge_req_addr),
    .bridge_req_wdata(bridge_req_wdata),
    .bridge_rsp_valid(bridge_rsp_valid)
);

bind bdf_lbist_top bdf_xmask_checker #(
    .NUM_CHAINS   (NUM_CHAINS),
    .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
    .PRPG_WIDTH   (PRPG_WIDTH),
    .CHAIN_DOMAIN (CHAIN_DOMAIN)
) u_xmask_checker (
    .clk(clk),
    .rst_n(rst_sync_n),
    .rf_static_mask(rf_static_mask),
    .seq_mode(seq_mode),
    .seq_dyn_mask(seq_dyn_mask),
    .seq_scope(seq_scope),
    .seq_scope_domain(seq_scope_domain),
    .seq_mask_seed(seq_mask_seed),
    .seq_xslice(seq_xslice),
    .prpg_mask_seed(prpg_mask_seed),
    .shift_lead_w0(shift_lead_w0),
    .shift_window_w0(shift_window_w0),
    .shift_topup_clear(shift_topup_clear),
    .shift_slice(shift_slice),
    .shift_slice_first(shift_slice_first),
    .shift_slice_index(shift_slice_index),
    .xmask_lfsr(u_xmask.xmask_lfsr_q),
    .xmask_bits(xmask_bits),
    .cmp_masked(u_compactor.cmp_masked)
);

bind bdf_diag bdf_diag_checker u_diag_checker (
    .clk(clk),
    .rst_n(rst_n),
    .seq_interval_end(seq_interval_end),
    .shift_lead_w0(shift_lead_w0),
    .shift_window_w0(shift_window_w0),
    .diag_golden_req(diag_golden_req)
);

bind bdf_occ bdf_gate_checker #(
    .NUM_DOMAINS(NUM_DOMAINS)
) u_gate_checker (
    .clk(clk),
    .rst_n(rst_n),
    .occ_enable(occ_enable_q),
    .cut_clk(cut_clk)
);

bind bdf_regfile bdf_lock_checker u_lock_checker (
    .clk(clk),
    .rst_n(rst_n),
    .locked(locked),
    .abort_accept(abort_accept),
    .table_write(register_write && (session_mapped || in_seed || in_mask || tp_ctrl_mapped ||
        tp_obs_mapped || in_mem || in_stream || in_throttle)),
    .golden_write(golden_start && req_write),
    .run_cfg_q(run_cfg_q),
    .irq_en_q(irq_en_q),
    .shift_cfg_q(shift_cfg_q),
    .timeout_q(timeout_q),
    .sticky_q(sticky_q),
    .apb_take(apb_take),
    .bridge_take(bridge_take),
    .req_write(req_write),
    .apb_rsp_valid(apb_rsp_valid),
    .apb_rsp_error(apb_rsp_error),
    .bridge_rsp_valid(bridge_rsp_valid),
    .bridge_rsp_error(bridge_rsp_error)
);

bind bdf_regfile bdf_answer_checker u_answer_checker (
    .clk(clk),
    .rst_n(rst_n),
    .bridge_req_valid(bridge_req_valid),
    .bridge_rsp_valid(bridge_rsp_valid),
    .diag_golden_req(diag_golden_req)
);

bind bdf_compactor bdf_compactor_checker u_compactor_checker (
    .clk(clk),
    .rst_n(rst_n),
    .shift_slice(shift_slice),
    .seq_load_first(seq_load_first),
    .cmp_misr_valid(cmp_misr_valid)
);

bind bdf_lbist_top bdf_exit_checker #(
    .NUM_CHAINS   (NUM_CHAINS),
    .NUM_CHANNELS (NUM_CHANNELS),
    .NUM_DOMAINS  (NUM_DOMAINS),
    .MAX_CHAIN_LEN(MAX_CHAIN_LEN)
) u_exit_checker (
    .clk(clk),
    .rst_n(rst_sync_n),
    .cut_test_mode(cut_test_mode),
    .rst_req(rst_req),
    .occ_enable(u_occ.occ_enable_q),
    .rf_abort(rf_abort),
    .seq_mode(seq_mode),
    .seq_state(seq_state),
    .seq_busy(seq_busy),
    .seq_evt_done(seq_evt_done),
    .seq_evt_cfg_error(seq_evt_cfg_error)
);

bind bdf_lbist_top bdf_bridge_checker u_bridge_checker (
    .tck(tck),
    .trst_n(trst_n),
    .ijtag_busy(ijtag_busy),
    .bridge_tck_done(bridge_tck_done),
    .bridge_tck_req(u_jtag_bridge.bridge_tck_req),
    .bridge_tck_write(u_jtag_bridge.bridge_tck_write),
    .bridge_tck_addr(u_jtag_bridge.bridge_tck_addr),
    .bridge_tck_wdata(u_jtag_bridge.bridge_tck_wdata),
    .bridge_tck_rdata(bridge_tck_rdata),
    .bridge_tck_error(bridge_tck_error),
    .clk(clk),
    .rst_n(rst_sync_n),
    .bridge_req_valid(bridge_req_valid),
    .bridge_req_write(bridge_req_write),
    .bridge_req_addr(bridge_req_addr),
    .bridge_req_wdata(bridge_req_wdata),
    .bridge_rsp_valid(bridge_rsp_valid),
    .bridge_rsp_rdata(bridge_rsp_rdata),
    .bridge_rsp_error(bridge_rsp_error)
);

bind bdf_seq bdf_seq_cover u_seq_cover (.*);

bind bdf_lbist_top bdf_top_cover #(
    .NUM_CHAINS   (NUM_CHAINS),
    .MAX_CHAIN_LEN(MAX_CHAIN_LEN),
    .NUM_DOMAINS  (NUM_DOMAINS),
    .NUM_CHANNELS (NUM_CHANNELS)
) u_top_cover (
    .clk(clk),
    .rst_n(rst_sync_n),
    .seq_mode(seq_mode),
    .seq_div_sel(seq_div_sel),
    .seq_fill(seq_fill),
    .seq_domains(seq_domains),
    .seq_reseed_next(seq_reseed_next),
    .seq_interval_end(seq_interval_end),
    .seq_abort_request(u_seq.abort_request),
    .seq_abort_pending(u_seq.abort_pending_q),
    .rf_static_mask(rf_static_mask),
    .shift_state(u_shift_ctrl.shift_state_q),
    .shift_stop_load(u_shift_ctrl.shift_stop_load),
    .shift_stop_gap(u_shift_ctrl.shift_stop_gap),
    .shift_window_w0(shift_window_w0),
    .shift_load_start(shift_load_start),
    .shift_capture_valid(shift_capture_valid),
    .occ_capture_hit(u_occ.occ_capture_hit),
    .chan_in(chan_in),
    .chan_strobe(chan_strobe)
);

bind bdf_lbist_top bdf_domain_checker #(
    .NUM_DOMAINS   (NUM_DOMAINS),
    .NUM_TP_CTRL   (NUM_TP_CTRL),
    .NUM_TP_OBS    (NUM_TP_OBS),
    .TP_CTRL_BITS  (TP_CTRL_BITS),
    .TP_OBS_BITS   (TP_OBS_BITS),
    .TP_CTRL_DOMAIN(TP_CTRL_DOMAIN),
    .TP_OBS_DOMAIN (TP_OBS_DOMAIN)
) u_domain_checker (
    .clk(clk),
    .rst_n(rst_sync_n),
    .rst_req(rst_req),
    .rst_ack(rst_ack),
    .cut_test_mode(cut_test_mode),
    .cut_se(cut_se),
    .cut_domain_test(cut_domain_test),
    .cut_iso(cut_iso),
    .rst_domains(rst_domains),
    .cut_tp_ctrl_en(cut_tp_ctrl_en),
    .cut_tp_obs_en(cut_tp_obs_en),
    .occ_enable(u_occ.occ_enable_q),
    .occ_capture_hit(u_occ.occ_capture_hit),
    .mb_domains_run(mb_domains_run),
    .rf_run_scope(rf_run_scope),
    .rf_run_domain(rf_run_domain),
    .seq_busy(seq_busy),
    .seq_scope(seq_scope),
    .seq_scope_domain(seq_scope_domain)
);

bind bdf_lbist_top bdf_domain_cover #(
    .NUM_DOMAINS(NUM_DOMAINS)
) u_domain_cover (
    .clk(clk),
    .rst_n(rst_sync_n),
    .rst_req(rst_req),
    .cut_test_mode(cut_test_mode),
    .cut_se(cut_se),
    .cut_domain_test(cut_domain_test),
    .cut_iso(cut_iso),
    .occ_enable(u_occ.occ_enable_q),
    .seq_scope(seq_scope),
    .seq_scope_domain(seq_scope_domain)
);
