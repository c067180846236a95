# Elaboration checks after read_slang

# Build the netlist
hierarchy -check
proc
flatten
opt_clean -purge

# Fail on any latch
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Fail on loops, undriven and multiply driven nets
check -assert

# Print a summary
stat
