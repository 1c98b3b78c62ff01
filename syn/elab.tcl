yosys hierarchy -check
yosys proc
yosys opt_clean

# unintended latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# loops, undriven and multiply driven nets
yosys check -assert
