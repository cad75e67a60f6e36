# Once the clock tree is built the propagated clock carries its skew, so the uncertainty of
# constraints.sdc drops to its jitter for setup and its margin for hold. The flow's repairs from
# clock tree synthesis on and the layout check both take these values.
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]
