# Elaboration checks
yosys hierarchy -check -top au_dcoh
yosys proc
yosys opt_clean

# Fail on any latch
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys select -clear

# Fail on loops, undriven and multiply driven nets
yosys check -assert
yosys stat -top au_dcoh
