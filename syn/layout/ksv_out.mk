# Hold repair after global routing leaves 15 endpoints at up to -0.4 ps with no margin.
# Repair to a 10 ps margin, so that the reroute and the extracted parasitics keep hold
# slack positive.
export HOLD_SLACK_MARGIN = 10
