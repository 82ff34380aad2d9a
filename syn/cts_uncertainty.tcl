# Clock uncertainty once the clock tree is built
#
# The propagated clock carries the tree's own skew, so setup keeps only the
# PHY clock's 0.10 ns of cycle-to-cycle jitter. Hold keeps 0.05 ns for
# variation of the tree's branch delays within one corner, which the slow and
# fast corners do not model.
set_clock_uncertainty -setup 0.10 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]
