# Global placement times the ports against an ideal clock that reaches every register at once,
# while the clock tree of car_bin_list comes to 420 to 460 ps at the slow corner. Without a latency
# the placer left the registered outputs some 120 um from their pins, where they missed by up to
# 70 ps behind the tree. The extra 50 ps cover the global routes, which came out slower than the
# placer's estimate: at 450 ps the outputs were 21 ps short after global routing. Only this step
# sees the latency, because the clock tree step reads the constraints again.
set_clock_latency 500 [get_clocks core_clk]
