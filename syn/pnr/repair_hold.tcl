# inputs arrive 50 ps after the edge, against a tree near 90 ps deep plus the
# clock uncertainty, so every input path needs padding. The flow's own hold
# repair stops at a cap on added buffers, which is lifted here.
#
# The walker reservation runs from sk_req through sk_ptw and back into sk_req
# in one cycle, from registers behind sk_req's own tree, so its inputs arrive
# far later than 50 ps and padding them would only cost setup. They get a
# later minimum, and the block timed whole checks their hold.
set reservation_inputs [get_ports -quiet {ww_any wf_valid wf_walker*}]
if {[llength $reservation_inputs] > 0} {
  set_input_delay -clock clk -min 200 $reservation_inputs
}
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
check_placement
