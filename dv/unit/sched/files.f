-Irtl/common
rtl/sched/scd_sched_age.v
rtl/sched/scd_sched_pick.v
rtl/sched/scd_sched_queue_pick.v
rtl/sched/scd_sched_rdq_pick.v
rtl/sched/scd_sched_share.v
rtl/sched/scd_sched_first.v
rtl/sched/scd_sched_pre_pick.v
rtl/sched/scd_sched_bank_sum.v
rtl/sched/scd_sched_queue_banks.v
rtl/sched/scd_sched_count.v
rtl/sched/scd_sched_rdq.v
rtl/sched/scd_sched_wrq_sum.v
rtl/sched/scd_sched_wrq.v
rtl/sched/scd_sched_bank_ok.v
rtl/sched/scd_sched_bus.v
rtl/sched/scd_sched_merge.v
rtl/sched/scd_sched_cand.v
rtl/sched/scd_sched_fwd.v
rtl/sched/scd_sched_bank_both.v
rtl/sched/scd_sched_fail.v
rtl/sched/scd_sched_state.v
rtl/sched/scd_sched_queues.v
rtl/sched/scd_sched_issue.v
rtl/sched/scd_sched.v
dv/sva/scd_sched_checker.sv
dv/unit/sched/sched_env.sv
dv/unit/sched/tb_sched.sv
dv/sva/scd_sched_wrq_checker.sv
dv/sva/scd_sched_order_rules.sv
dv/sva/scd_sched_order_checker.sv
dv/sva/scd_sched_order_bind.sv
