# Repair hold to 40 ps: output paths lose up to about 33 ps of hold slack at the
# fast corner between the global-route estimate and the final extraction
export HOLD_SLACK_MARGIN = 40
