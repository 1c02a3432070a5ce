# ============================================================================
# elab.ys : elaboration checks for latches, loops and drivers
# ============================================================================
hierarchy -check
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat
