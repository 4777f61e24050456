# Layout settings of arn_smx

# Repair hold to 45 ps at the fast corner, because the routed clock tree
# comes out about 37 ps shorter than the global-route estimate, and that
# much is lost on the outputs against the neighbours' fixed 240 ps latency
export HOLD_SLACK_MARGIN = 45
