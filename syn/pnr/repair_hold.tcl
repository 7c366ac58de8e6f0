# inputs arrive 50 ps after the edge, against a tree near 90 ps deep plus the
# clock uncertainty, so every input path needs padding. The flow's own hold
# repair stops at a cap on added buffers, which is lifted here.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
check_placement
