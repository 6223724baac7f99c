// ============================================================================
// scd_datapath_rd_checker.sv : read return and forward staging assertions
// ============================================================================
module scd_datapath_rd_checker (
    input logic clk,
    input logic rst_n,
    input logic rel_valid,
    input logic word_busy,
    input logic rel_busy,
    input logic dram_load,
    input logic fwd_load,
    input logic fwd_go,
    input logic fwd_space,
    input logic fwd_data_valid_reg,
    input logic hold_valid_reg,
    input logic fail_load,
    input logic fail_overflow,
    input logic rret_valid,
    input logic rd_done_valid
);

  // One line per clock into the ECC output register
  a_out_single_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({dram_load, fwd_load, fail_load}));

  // Forward staging never holds two lines
  a_hold_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(hold_valid_reg && fwd_data_valid_reg));

  a_fwd_go_space :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_go |-> fwd_space);

  // DRAM data is never delayed by a forward
  a_dram_first :
  assert property (@(posedge clk) disable iff (!rst_n) dram_load |-> !fwd_load);

  // The output data is steered by rel_busy, which covers every release
  a_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> rel_busy);

  a_busy_within_word :
  assert property (@(posedge clk) disable iff (!rst_n) rel_busy |-> word_busy);

  // A forward leaves the hold register once no line can be released
  a_hold_drains :
  assert property (@(posedge clk) disable iff (!rst_n)
      (hold_valid_reg && !rel_busy) |-> fwd_load);

  // Failed reads are queued, one per clock
  a_fail_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !fail_overflow);

  a_return_done :
  assert property (@(posedge clk) disable iff (!rst_n) rret_valid |-> rd_done_valid);

endmodule

bind scd_datapath_rd scd_datapath_rd_checker u_scd_datapath_rd_checker (.*);
