[tasks]
scope
clock
scan
points

[options]
mode prove
scope: timeout 120
clock: timeout 300
scan: timeout 120
points: timeout 300

[engines]
abc pdr

[script]
scope: read_slang -Werror=unconnected-input-port -D FORMAL -D SCOPE -I . --top bdf_domain_formal bdf_sync.v bdf_seq_check.v bdf_seq_session.v bdf_seq_rerun.v bdf_seq.v bdf_shift_ctrl.v bdf_occ.v bdf_clock_gate.v bdf_tp_ctrl.v bdf_domain_formal.sv
clock: read_slang -Werror=unconnected-input-port -D FORMAL -D CLOCK -D SESSION_INVARIANTS -D SHIFT_INVARIANTS -I . --top bdf_domain_formal bdf_sync.v bdf_seq_check.v bdf_seq_session.v bdf_seq_rerun.v bdf_seq.v bdf_shift_ctrl.v bdf_occ.v bdf_clock_gate.v bdf_tp_ctrl.v bdf_domain_formal.sv
scan: read_slang -Werror=unconnected-input-port -D FORMAL -D SCAN -I . --top bdf_domain_formal bdf_sync.v bdf_seq_check.v bdf_seq_session.v bdf_seq_rerun.v bdf_seq.v bdf_shift_ctrl.v bdf_occ.v bdf_clock_gate.v bdf_tp_ctrl.v bdf_domain_formal.sv
points: read_slang -Werror=unconnected-input-port -D FORMAL -D POINTS -D SESSION_INVARIANTS -I . --top bdf_domain_formal bdf_sync.v bdf_seq_check.v bdf_seq_session.v bdf_seq_rerun.v bdf_seq.v bdf_shift_ctrl.v bdf_occ.v bdf_clock_gate.v bdf_tp_ctrl.v bdf_domain_formal.sv
prep -top bdf_domain_formal

[files]
../../rtl/include/bdf_defs.vh
../../rtl/include/bdf_regmap.vh
../../rtl/include/bdf_mbist_defs.vh
../../rtl/tech/bdf_sync.v
../../rtl/tech/bdf_clock_gate.v
../../rtl/bdf_seq_check.v
../../rtl/bdf_seq_session.v
../../rtl/bdf_seq_rerun.v
../../rtl/bdf_seq.v
../../rtl/bdf_shift_ctrl.v
../../rtl/bdf_occ.v
../../rtl/bdf_tp_ctrl.v
bdf_domain_formal.sv
