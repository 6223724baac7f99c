// ============================================================================
// scd_sched_order_bind.sv : order checker binding for the unit testbench
// ============================================================================

bind scd_sched scd_sched_order_checker #(
    .RANKS     (RANKS),
    .RD_ENTRIES(RD_ENTRIES),
    .WR_ENTRIES(WR_ENTRIES)
) u_order_checker (
    .*,
    .mode_hold('0)
);
