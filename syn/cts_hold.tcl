# Hold repair after the clock tree
# Registers that capture unit inputs miss hold by about the tree's insertion
# delay, because the budgets at the ports count from the ideal clock edge. We
# let hold repair add more buffers than its default share to pad those paths.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
