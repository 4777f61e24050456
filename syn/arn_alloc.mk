# Repair hold to 40 ps: a path lost its last ps of hold slack at the fast corner
# between the global-route estimate and the final extraction with the 20 ps margin
export HOLD_SLACK_MARGIN = 40
