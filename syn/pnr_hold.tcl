# The ports' minimum delay of 20 ps is set against an ideal clock, while the
# registers see the propagated tree about 90 ps later, so every short input
# path needs hold buffers. The flow's own repair stops at 20 percent more
# buffers, too few for units whose inputs go straight to registers.
repair_timing -hold -hold_margin 0 -max_buffer_percent 60
