# Elaboration check of one build

yosys -import
set small $::env(SMALL)

# Read the design of this build
read_slang -D SYNTHESIS syn/asap7_macros.v -F rtl/clm_lmac.f --top clm_lmac -G SMALL_BUILD=$small
hierarchy -check -top clm_lmac
yosys proc

# Check drivers and loops, then latches
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
puts "elab: SMALL_BUILD=$small no latches, loops or driver faults"
