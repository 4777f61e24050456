# Layout settings of arn_fch

# Spread the cells, so the 2048-bit staging words find routing tracks between them
export PLACE_DENSITY = 0.40

# Repair hold to 40 ps, as arn_app needed for its output ports at the fast corner
export HOLD_SLACK_MARGIN = 40
