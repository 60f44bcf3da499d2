# Structural checks after read_slang

hierarchy -check -top bdf_lbist_top
proc
flatten

# Name latches after the nets they drive
rename -wire t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH*_ t:$_DLATCHSR_*_ t:$sr t:$_SR_*_

# List every latch
log ELAB-LATCHES-BEGIN
select -list t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH*_ t:$_DLATCHSR_*_ t:$sr t:$_SR_*_
log ELAB-LATCHES-END

# Allow only the clock gate latch
select -assert-none t:$adlatch t:$dlatchsr t:$_DLATCH*_ t:$_DLATCHSR_*_ t:$sr t:$_SR_*_
select -assert-none t:$dlatch a:src=*rtl/tech/bdf_clock_gate.v:* %d

# Refuse initial values, which synthesis drops
select -assert-none a:init t:$meminit*

# Find undriven and multiply driven nets
check -assert

# Find combinational loops
scc -select
select -assert-none %
log ELAB-CHECKS-PASSED
