# Map an elaborated CUT fixture to flat kyupy gates

# Synthesize without the default mapping
synth -flatten -noabc
dfflegalize -cell $_DFF_P_ x -cell $_DFF_PN0_ x

# Name every flop after its chain_q bit while that is still the name of its
# output net. Later passes may move the net name to an alias.
rename -wire t:$_DFF_P_ t:$_DFF_PN0_

# Map to gates that kyupy simulates natively
abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX,AOI3,OAI3,AOI4,OAI4

# Drop alias wires, which kyupy does not need
opt_clean -purge
check -assert
stat

# Rename the gates last, because Yosys does not know the kyupy cells
techmap -map dv/cut/kyupy_cells_map.v
