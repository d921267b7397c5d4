# Hold repair again, with room for more buffers
#
# Units whose inputs reach flip-flops through little logic need a delay buffer on
# nearly every input bit, more than the resizer's default share of the design, so
# the flow's own hold repair stops early on them.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement
