# Every input bit of these units that is written straight into a macro needs
# hold padding for the whole clock tree latency, more buffers than the default
# cap of hold repair allows, so the cap is raised here.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(SKR_HOLD_BUFFER_PERCENT)
detailed_placement
