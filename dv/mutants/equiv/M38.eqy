# M38: the extra pass of the median loop has m equal to MEAS_MAX, 7, and
# meas_count is three bits wide, so its guard m < meas_count never holds.
[gold]
read_slang -I@ROOT@/rtl/common @ROOT@/rtl/train/scd_drift_lane.v --top scd_drift_lane
prep -top scd_drift_lane

[gate]
read_slang -I@ROOT@/rtl/common @GATE@ --top scd_drift_lane
prep -top scd_drift_lane

[strategy sat]
use sat
depth 5

# The loop variable ends one count higher; only the outputs must agree.
[match scd_drift_lane]
gold-nomatch m
gate-nomatch m
