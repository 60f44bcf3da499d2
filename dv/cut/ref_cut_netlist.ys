# Reference CUT gate netlist for kyupy (run from the repository root)

read_verilog -Idv/cut dv/cut/bdf_ref_cut.v dv/cut/bdf_cut_scan_chains.v dv/cut/bdf_cut_chirp_seq.v
read_verilog -Idv/cut dv/cut/bdf_cut_decim.v dv/cut/bdf_cut_rx_chain.v
read_verilog -Idv/cut dv/cut/bdf_cut_cpu.v dv/cut/bdf_cut_alu.v
hierarchy -check -top bdf_ref_cut
script dv/cut/cut_netlist_map.ys
