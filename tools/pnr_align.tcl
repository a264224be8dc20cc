# laypnr hook: port clock follows the clock tree

# Give clk_io the latency at which clk reaches the registers, at every step
align_virtual_clocks -follow
