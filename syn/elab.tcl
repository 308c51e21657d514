set variant $::env(VARIANT)
set top stg_pam4rx_$variant
set lanes $::env(LANES)

yosys read_slang -f $::env(FILELIST) --top $top -G LANES=$lanes
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean

# Unintended latches, loops, undriven or multiply driven nets fail the run
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
