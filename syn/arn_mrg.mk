# Layout settings of arn_mrg

# Repair hold to 40 ps at the fast corner, because the routed clock tree
# comes out about 20 ps shorter than the global-route estimate, and that
# much is lost on the outputs against the neighbours' fixed 240 ps latency
export HOLD_SLACK_MARGIN = 40
