# =============================================================================
# elab_checks.ys : elaboration checks after read_slang
# =============================================================================

hierarchy -check
proc
flatten
opt_clean

# Undriven, multiply driven nets and combinational loops
check -assert

# No latch of any kind
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH_*
