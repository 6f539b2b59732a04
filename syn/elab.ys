# ============================================================================
# elab.ys : structural checks after elaboration
# ============================================================================

hierarchy -check
proc
opt_clean
# latches, combinational loops, undriven and multiply driven nets all fail;
# the design is read with its hierarchy kept, so a modport output that a
# module leaves undriven shows up as a second driver
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert -noinit
