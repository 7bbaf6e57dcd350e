# HOLD REPAIR
# An input port meets hold only once its path covers the unit's clock tree
# beyond the 100 ps minimum input delay, some hundreds of picoseconds in a
# large unit, and a unit has a thousand or more inputs. That takes more
# hold buffers than the flow's own repair may add, so hold is repaired
# again here with a larger share.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 80
detailed_placement
check_placement
