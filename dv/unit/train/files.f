-Irtl/common
rtl/train/scd_train_win.v
rtl/train/scd_train_regs.v
rtl/train/scd_train_sweep.v
rtl/train/scd_train_mode.v
rtl/train/scd_train_cmd.v
rtl/train/scd_train_sample.v
rtl/train/scd_train_result.v
rtl/train/scd_train_seq.v
rtl/train/scd_train.v
dv/sva/scd_train_win_checker.sv
dv/sva/scd_train_sweep_checker.sv
dv/sva/scd_train_checker.sv
dv/unit/train/tb_train_bind.sv
dv/unit/train/tb_train.sv
