# Timing additions before placement

# Time data pins only
# The reset net has no buffers until placement, so recovery and removal at
# the asynchronous reset pins are left to layout, which times them on the
# buffered net. The first reset stage still reaches every second stage at a
# D pin, so that path stays timed here.
set_false_path -to [all_registers -async_pins]
