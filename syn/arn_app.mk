# Layout settings of arn_app

# Repair hold to 40 ps: at 20 ps the output ports (sys_rd_req_o, gate_o) ended up to 9 ps short at the fast corner after detailed routing
export HOLD_SLACK_MARGIN = 40
