// ============================================================================
// scd_err_checker.sv : freeze, mode register and recovery bound assertions
// ============================================================================
`include "scd_defs.vh"

module scd_err_checker #(
    parameter int RANKS = 2,
    parameter int BOUND = 8192
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [                 `SCD_PHASES-1:0] slot_valid,
    input logic [      `SCD_PHASES*`SCD_CMD_W-1:0] slot_cmd,
    input logic [                 `SCD_PHASES-1:0] slot_rank,
    input logic [       `SCD_PHASES*`SCD_BG_W-1:0] slot_bg,
    input logic [       `SCD_PHASES*`SCD_BA_W-1:0] slot_ba,
    input logic [`SCD_PHASES*`SCD_DRAM_ADDR_W-1:0] slot_addr,
    input logic [      `SCD_PHASES*`SCD_SRC_W-1:0] slot_src,
    input logic                                    m_mnt_valid,
    input logic [                  `SCD_CMD_W-1:0] m_mnt_cmd,
    input logic                                    m_mnt_rank,
    input logic [                   `SCD_BG_W-1:0] m_mnt_bg,
    input logic [                   `SCD_BA_W-1:0] m_mnt_ba,
    input logic [            `SCD_DRAM_ADDR_W-1:0] m_mnt_addr,
    input logic                                    m_mnt_ready,
    input logic                                    err_freeze,
    input logic                                    err_rd_hold,
    input logic                                    rb_valid,
    input logic                                    rd_discard_valid,
    input logic [                 `SCD_TIME_W-1:0] rd_discard_since,
    input logic [                 `SCD_TIME_W-1:0] err_now,
    input logic [              `SCD_CFG_ERR_W-1:0] cfg_err,
    input logic                                    alert_busy,
    input logic                                    read_busy,
    input logic                                    pulse_low,
    input logic                                    err_flush,
    input logic                                    err_close,
    input logic                                    init_restart,
    input logic                                    halted,
    input logic                                    init_done,
    input logic                                    queues_empty,
    input logic                                    train_idle,
    input logic                                    dram_reset_n
);

  localparam int PHASES = `SCD_PHASES;
  localparam int CMD_W = `SCD_CMD_W;
  localparam int SRC_W = `SCD_SRC_W;
  localparam int BANKS = 16;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Maintenance handshake
  // ==========================================================================
  a_hold_request :
  assert property (m_mnt_valid && !m_mnt_ready |=> m_mnt_valid && $stable(m_mnt_cmd) &&
                   $stable(m_mnt_rank) && $stable(m_mnt_bg) && $stable(m_mnt_ba) &&
                   $stable(m_mnt_addr))
  else $error("error unit request changed before ready");

  a_request_in_freeze :
  assert property (m_mnt_valid |-> err_freeze)
  else $error("error unit request outside the freeze");

  // ==========================================================================
  // Only the error source during the freeze
  // ==========================================================================
  // A command placed in the clock the freeze rises is shown one clock later,
  // so the slot bus is checked from the second clock of the freeze on.
  logic foreign;

  always_comb begin
    foreign = 1'b0;
    for (int p = 0; p < PHASES; p++) begin
      if (slot_valid[p] && slot_src[p*SRC_W+:SRC_W] != `SCD_SRC_ERR) foreign = 1'b1;
    end
  end

  a_freeze_error_only :
  assert property ($past(err_freeze, 1) && $past(err_freeze, 2) |-> !foreign)
  else $error("command of another source placed during the freeze");

  // ==========================================================================
  // No MRS to a rank with an open bank
  // ==========================================================================
  logic [RANKS*BANKS-1:0] open_reg;
  logic [RANKS*BANKS-1:0] open_next;
  logic                   mrs_open;

  always_comb begin
    logic [CMD_W-1:0] cmd;
    int bank;
    int rank;
    open_next = open_reg;
    mrs_open  = 1'b0;
    for (int p = 0; p < PHASES; p++) begin
      if (slot_valid[p]) begin
        cmd  = slot_cmd[p*CMD_W+:CMD_W];
        rank = (RANKS > 1) ? int'(slot_rank[p]) : 0;
        bank = rank * BANKS + int'({slot_bg[p*2+:2], slot_ba[p*2+:2]});
        case (cmd)
          `SCD_CMD_ACT: open_next[bank] = 1'b1;
          `SCD_CMD_PRE, `SCD_CMD_RDA, `SCD_CMD_WRA: open_next[bank] = 1'b0;
          `SCD_CMD_PREA: open_next[rank*BANKS+:BANKS] = '0;
          `SCD_CMD_MRS: if (|open_next[rank*BANKS+:BANKS]) mrs_open = 1'b1;
          default: ;
        endcase
      end
    end
  end

  // A DRAM reset closes every bank.
  always_ff @(posedge clk) begin
    if (!rst_n || !dram_reset_n) open_reg <= '0;
    else open_reg <= open_next;
  end

  a_no_mrs_open_bank :
  assert property (!mrs_open)
  else $error("MRS to a rank with an open bank");

  // ==========================================================================
  // Every recovery ends
  // ==========================================================================
  // The alert recovery is timed only while ALERT_n is high, since a stuck
  // alert holds the freeze on purpose.
  int alert_clocks;
  int read_clocks;

  always_ff @(posedge clk) begin
    if (!rst_n || !alert_busy) alert_clocks <= 0;
    else if (!pulse_low) alert_clocks <= alert_clocks + 1;
    if (!rst_n || !read_busy) read_clocks <= 0;
    else if (!halted) read_clocks <= read_clocks + 1;
  end

  a_alert_recovery_ends :
  assert property (alert_clocks < BOUND)
  else $error("alert recovery longer than %0d clocks", BOUND);

  a_read_recovery_ends :
  assert property (read_clocks < BOUND)
  else $error("read recovery longer than %0d clocks", BOUND);

  a_read_hold :
  assert property (read_busy |-> err_rd_hold)
  else $error("read recovery without the read hold");

  a_discard_in_freeze :
  assert property (rd_discard_valid |-> err_freeze)
  else $error("discard outside the freeze");

  a_discard_since :
  assert property (rd_discard_valid |->
                   rd_discard_since == err_now - `SCD_TIME_W'(cfg_err[`SCD_ERR_PAR_WIN]))
  else $error("discard window start is not the current time less the window");

  a_rollback_source :
  assert property (rb_valid |-> alert_busy || read_busy)
  else $error("rollback with no recovery");

  // ==========================================================================
  // Halt
  // ==========================================================================
  a_flush_frozen :
  assert property (err_flush |-> err_freeze && halted)
  else $error("flush outside a frozen halt");

  a_flush_quiet :
  assert property (err_flush |-> !m_mnt_valid && !rb_valid && !alert_busy)
  else $error("recovery request or rollback during a flush");

  a_close_halted :
  assert property (err_close |-> halted && err_freeze)
  else $error("grants closed outside a halt");

  a_restart_empty :
  assert property (init_restart |-> queues_empty && init_done && !err_flush)
  else $error("initialization restarted with queued requests");

  a_restart_train_idle :
  assert property (init_restart |-> train_idle)
  else $error("initialization restarted while training or drift still writes its taps");

  a_restart_ends_halt :
  assert property (init_restart |=> !halted)
  else $error("halt kept after the restart");

endmodule
