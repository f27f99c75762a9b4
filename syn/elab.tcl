set top $::env(TOP)
set flist $::env(FLIST)
set defines $::env(DEFINES)

# The segment byte networks unroll past the front end's default limit of 4,000.
yosys read_slang {*}$defines -f $flist --top $top --unroll-limit 65536
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# No latch may be inferred anywhere
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_*

# Loops, undriven and multiply driven nets
yosys tee -o $::env(REPORT) check -assert
