yosys -import

set variant $::env(VARIANT)
set top stg_pam4rx_$variant
set lanes $::env(LANES)

read_slang -f $::env(FILELIST) --top $top -G LANES=$lanes
hierarchy -check -top $top
proc
opt_clean

# Unintended latches, loops, undriven or multiply driven nets fail the run
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
check -assert
