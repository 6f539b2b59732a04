# ============================================================================
# elab.ys : structural checks after elaboration
# ============================================================================

hierarchy -check
proc
opt_clean
# latches, combinational loops, undriven and multiply driven nets all fail
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert -noinit
