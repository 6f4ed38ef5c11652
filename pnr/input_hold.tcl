# The input stream of the block is timed from the clock port, so each of its
# registers needs about as much hold delay as the insertion delay of the
# clock tree. That takes more buffers than hold repair adds by default.
repair_timing -hold -max_buffer_percent 40
detailed_placement
