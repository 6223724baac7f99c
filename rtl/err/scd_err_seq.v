// ============================================================================
// scd_err_seq.v : parity and write CRC recovery sequence
// ============================================================================
`include "scd_defs.vh"

module scd_err_seq #(
    parameter RANKS   = 2,
    parameter WIDTH_W = 10
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`SCD_TIME_W-1:0] now,
    input wire                   par_on,
    input wire                   crc_on,
    input wire                   gear_on,
    input wire [      RANKS-1:0] rank_enable,

    // configuration
    /* verilator lint_off UNUSEDSIGNAL */  // timings and opcodes are read in part
    input wire [`SCD_CFG_TIM_W-1:0] cfg_tim,
    input wire [ `SCD_CFG_MR_W-1:0] cfg_mr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [       WIDTH_W-1:0] cfg_crc_pw,
    input wire [       WIDTH_W-1:0] cfg_par_pw,
    input wire [               7:0] cfg_par_win,
    input wire [               7:0] cfg_par_win_next,
    input wire [               7:0] cfg_crc_win,
    input wire [               7:0] cfg_replay_limit,

    // filtered alert
    input wire               pulse_start,
    input wire               pulse_end,
    input wire [WIDTH_W-1:0] pulse_width,
    input wire               pulse_low,
    input wire               alert_high,

    // history and rank state
    output wire                              snap,
    output wire                              collect,
    output wire                              clear,
    input  wire [                 RANKS-1:0] rank_sr,
    input  wire [                 RANKS-1:0] rank_pd,
    input  wire [                 RANKS-1:0] rank_cke,
    input  wire [                 RANKS-1:0] rank_sleep,
    input  wire [                 RANKS-1:0] ref_win,
    input  wire [                 RANKS-1:0] zqcs_win,
    input  wire [                 RANKS-1:0] power_win,
    input  wire [                 RANKS-1:0] train_win,
    input  wire [                 RANKS-1:0] drift_win,
    input  wire [                 RANKS-1:0] doubt_mr3,
    input  wire [                 RANKS-1:0] doubt_mr1,
    input  wire [                 RANKS-1:0] doubt_mr6,
    input  wire [                 RANKS-1:0] mode_mr3,
    input  wire [                 RANKS-1:0] mode_mr1,
    input  wire [                 RANKS-1:0] mode_mr6,
    input  wire [                 RANKS-1:0] mode_pda,
    input  wire [RANKS*`SCD_MR_OPCODE_W-1:0] sw_copy_mr3,
    input  wire [RANKS*`SCD_MR_OPCODE_W-1:0] sw_copy_mr1,
    input  wire [RANKS*`SCD_MR_OPCODE_W-1:0] sw_copy_mr6,
    input  wire [      RANKS*`SCD_SRC_W-1:0] mode_owner,
    input  wire                              init_busy,
    input  wire                              init_win,
    input  wire [                       2:0] init_index,
    input  wire                              sw_win,
    input  wire                              sw_rank,
    input  wire [                       2:0] sw_index,
    input  wire [      `SCD_MR_OPCODE_W-1:0] sw_opcode,
    input  wire                              sw_pda,
    input  wire [         `SCD_DQ_BYTES-1:0] sw_mask,
    input  wire [                 RANKS-1:0] gear_win,
    input  wire [                 RANKS-1:0] gear_open,
    input  wire [                 RANKS-1:0] gear_sync_due,
    input  wire                              rd_inflight,

    // maintenance port
    output reg                         m_mnt_valid,
    output reg  [      `SCD_CMD_W-1:0] m_mnt_cmd,
    output wire                        m_mnt_rank,
    output reg  [       `SCD_BG_W-1:0] m_mnt_bg,
    output reg  [       `SCD_BA_W-1:0] m_mnt_ba,
    output reg  [`SCD_DRAM_ADDR_W-1:0] m_mnt_addr,
    output wire [      `SCD_TAG_W-1:0] m_mnt_tag,
    input  wire                        m_mnt_ready,

    // freeze, discard and rollback
    output wire                   freeze,
    output wire                   discard_valid,
    output wire [`SCD_TIME_W-1:0] discard_since,
    output wire                   rb_req,
    output wire [`SCD_TIME_W-1:0] rb_rd_since,
    output wire [`SCD_TIME_W-1:0] rb_wr_since,

    // owners
    output wire [           RANKS-1:0] redo_ref,
    output wire [           RANKS-1:0] redo_zqcs,
    output wire                        init_redo_valid,
    output wire [                 2:0] init_redo_index,
    output wire                        sw_redo_valid,
    output wire                        sw_redo_rank,
    output wire [                 2:0] sw_redo_index,
    output wire [`SCD_MR_OPCODE_W-1:0] sw_redo_opcode,
    output wire                        sw_redo_pda,
    output wire [   `SCD_DQ_BYTES-1:0] sw_redo_mask,
    output wire [           RANKS-1:0] train_restart,
    output wire [           RANKS-1:0] drift_restart,

    // events and status
    output wire       int_par_replay,
    output wire       int_crc_replay,
    output wire       int_replay_limit,
    output wire       busy,
    output reg  [7:0] replay_run
);

  // ==========================================================================
  // States and fields
  // ==========================================================================
  localparam TIME_W = `SCD_TIME_W;
  localparam ADDR_W = `SCD_DRAM_ADDR_W;
  localparam OPCODE_W = `SCD_MR_OPCODE_W;
  localparam MR_FIELD_W = 32;
  localparam MR_COUNT = 7;
  localparam RANK_W = (RANKS > 1) ? $clog2(RANKS) : 1;
  localparam A10 = 10;
  localparam BIT_PAR_STATUS = 4;
  localparam [2:0] MR_GEAR = 3'd3;
  localparam PW_W = WIDTH_W + 1;

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_CLASSIFY = 5'd1;
  localparam [4:0] ST_PAR_WAIT = 5'd2;
  localparam [4:0] ST_RANK_NEXT = 5'd3;
  localparam [4:0] ST_WAKE_PDE = 5'd4;
  localparam [4:0] ST_WAKE_CKESR = 5'd5;
  localparam [4:0] ST_WAKE_EXIT = 5'd6;
  localparam [4:0] ST_WAKE_XS = 5'd7;
  localparam [4:0] ST_RESTORE = 5'd8;
  localparam [4:0] ST_RESTORE_MOD = 5'd9;
  localparam [4:0] ST_PREA = 5'd10;
  localparam [4:0] ST_TRP = 5'd11;
  localparam [4:0] ST_MR5 = 5'd12;
  localparam [4:0] ST_TMOD = 5'd13;
  localparam [4:0] ST_REF = 5'd14;
  localparam [4:0] ST_DRAIN = 5'd15;
  localparam [4:0] ST_CLOSE_NEXT = 5'd16;
  localparam [4:0] ST_CLOSE = 5'd17;
  localparam [4:0] ST_SW_MRS = 5'd18;
  localparam [4:0] ST_SW_MOD = 5'd19;
  localparam [4:0] ST_ROLLBACK = 5'd20;
  localparam [4:0] ST_SW_TRP = 5'd21;
  localparam [4:0] ST_HAND = 5'd22;
  localparam [4:0] ST_GEAR_MRS = 5'd23;
  localparam [4:0] ST_GEAR_WAIT = 5'd24;
  localparam [4:0] ST_GEAR_SYNC = 5'd25;

  // Mode registers that a software mode can use, in hand-over order
  localparam MODES = 3;
  localparam OWED_W = RANKS * MODES;
  localparam BIT_PDA = 4;

  // Waits in CK start three CK early, because the phase of the placed
  // command is not known here, and end with at most one clock of CK left.
  localparam [15:0] PHASE_SLACK = 16'd3;
  localparam [15:0] CK_PER_CLOCK = 16'd4;

  // tVREFDQX is 150 ns, waited as its 240 CK at tCK 0.625 ns, which also
  // covers every slower clock (JESD79-4, section VREFDQ Calibration).
  localparam [15:0] T_VREFDQX = 16'd240;
  // A PDA burst is five CK long when write CRC frames it as BL10
  localparam [15:0] PDA_BURST_CK = 16'd5;

  wire replay_on = par_on || crc_on;

  function automatic [OPCODE_W-1:0] opcode_of;
    input [`SCD_CFG_MR_W-1:0] table_bits;
    input rank;
    input [2:0] index;
    reg [3:0] field;
    begin
      field     = (rank ? MR_COUNT[3:0] : 4'd0) + {1'b0, index};
      opcode_of = table_bits[field*MR_FIELD_W+:OPCODE_W];
    end
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  reg     [       4:0] state_reg;
  reg     [       4:0] state_next;
  reg     [TIME_W-1:0] anchor_reg;
  reg     [TIME_W-1:0] anchor_next;
  reg                  parity_reg;
  reg                  parity_next;
  reg                  restart_reg;
  reg     [  PW_W-1:0] pw_ck_reg;
  reg                  rank_reg;
  reg                  rank_next;
  reg     [ RANKS-1:0] todo_reg;
  reg     [ RANKS-1:0] todo_next;
  reg     [ RANKS-1:0] involved_reg;
  reg     [ RANKS-1:0] involved_next;
  reg     [ RANKS-1:0] wake_reg;
  reg     [ RANKS-1:0] wake_next;
  reg                  wake_late_reg;
  reg                  wake_late_next;
  reg     [ RANKS-1:0] restored_train_reg;
  reg     [ RANKS-1:0] restored_train_next;
  reg     [ RANKS-1:0] restored_drift_reg;
  reg     [ RANKS-1:0] restored_drift_next;
  reg     [       2:0] restore_reg;
  reg     [       2:0] restore_next;
  reg     [      15:0] wait_ck_reg;
  reg     [      15:0] wait_ck_next;
  reg     [       7:0] run_next;
  reg     [       7:0] gap_reg;
  reg     [       7:0] gap_next;
  reg     [OWED_W-1:0] reenter_reg;
  reg     [OWED_W-1:0] reenter_next;
  reg     [OWED_W-1:0] owed_reg;
  reg     [OWED_W-1:0] owed_next;
  reg                  pda_handed_reg;
  reg                  pda_handed_next;
  reg                  gear_redo_reg;
  reg                  gear_redo_next;
  reg                  gear_done_reg;
  reg                  gear_done_next;

  wire                 placed = m_mnt_valid && m_mnt_ready;
  wire                 wait_over = (wait_ck_reg <= CK_PER_CLOCK);
  wire    [      15:0] wait_ck_step = wait_over ? 16'd0 : wait_ck_reg - CK_PER_CLOCK;
  wire                 idle = (state_reg == ST_IDLE);
  wire                 start_new = idle && pulse_start && replay_on;
  wire                 restart_any = !idle && (restart_reg || pulse_start);
  wire                 request_open = m_mnt_valid && !m_mnt_ready;
  wire                 pw_done = (pw_ck_reg >= {1'b0, cfg_par_pw});

  // rank choice: the lowest rank still to do
  reg     [RANK_W-1:0] first_todo;
  reg                  any_todo;
  integer              rank;

  always @(*) begin
    first_todo = {RANK_W{1'b0}};
    any_todo   = 1'b0;
    for (rank = RANKS - 1; rank >= 0; rank = rank - 1) begin
      if (todo_reg[rank]) begin
        first_todo = rank[RANK_W-1:0];
        any_todo   = 1'b1;
      end
    end
  end

  // ranks taking part: awake ones, and those with a power edge in the window
  wire [RANKS-1:0] awake = rank_cke & ~rank_sr & ~rank_pd;
  wire [RANKS-1:0] involve = rank_enable & (awake | power_win);
  wire [RANKS-1:0] need_mr3 = mode_mr3 | doubt_mr3;
  wire [RANKS-1:0] need_mr1 = mode_mr1 | doubt_mr1;
  wire [RANKS-1:0] need_mr6 = mode_mr6 | doubt_mr6;
  wire [2:0] restore_of_first = {need_mr6[first_todo], need_mr1[first_todo], need_mr3[first_todo]};
  wire [2:0] modes_of_first = {mode_mr6[first_todo], mode_mr1[first_todo], mode_mr3[first_todo]};

  // A device in MPR, write leveling or VREFDQ training mode takes no
  // power-down entry, so a rank whose CKE is high is woken after its restore.
  wire wake_after_restore = wake_reg[first_todo] && rank_cke[first_todo] && (|restore_of_first);

  // Gear-down entry of a rank. A rank whose entry has not reached its sync
  // pulse, or whose gear-down MR3 is in the window, may hold devices still
  // in 1N mode or waiting for the pulse. It first gets the sync pulse that
  // is due, then the gear-down MR3 again in 1N form and a new sync pulse,
  // and only after tCMD_GEAR the rest of its recovery. The entry of a rank
  // woken first is decided after its exit, and a rank woken after its
  // restores has had its entry before them.
  wire [RANKS-1:0] gear_sync_first = {RANKS{gear_on}} & gear_sync_due;
  wire [RANKS-1:0] gear_redo = {RANKS{gear_on}} & (gear_win | (gear_open & ~gear_sync_due));
  wire gear_rank = (state_reg == ST_RANK_NEXT) ? first_todo[0] : rank_reg;
  wire gear_start = (gear_sync_first[gear_rank] || gear_redo[gear_rank]) &&
      ((state_reg == ST_RANK_NEXT) || !gear_done_reg);

  wire [15:0] t_rp = {8'd0, cfg_tim[`SCD_TIM_RP]};
  wire [15:0] t_mod = {8'd0, cfg_tim[`SCD_TIM_MOD]};
  wire [15:0] t_wl = {8'd0, cfg_tim[`SCD_TIM_WL]};
  wire [15:0] t_ckesr = {8'd0, cfg_tim[`SCD_TIM_CKESR]};
  wire [15:0] t_xs = cfg_tim[`SCD_TIM_XS];
  wire [15:0] t_xsdll = cfg_tim[`SCD_TIM_XSDLL];
  wire [15:0] t_exit = (t_xsdll > t_xs) ? t_xsdll : t_xs;
  wire [WIDTH_W-1:0] limit_crc = cfg_crc_pw;
  wire [15:0] t_sync_gear = t_mod + 16'd4;

  // A PDA MRS takes effect after its burst, so the next command waits WL,
  // the burst and tMOD, which is at least tMRD_PDA (JESD79-4, section Per
  // DRAM Addressability). The MR6 restore can end VREFDQ training on a
  // device, so the PREA after it waits tVREFDQX.
  wire [15:0] t_pda = t_wl + PDA_BURST_CK + t_mod;
  wire [15:0] t_vref_exit = (t_mod > T_VREFDQX) ? t_mod : T_VREFDQX;

  // A software MRS that sets a mode bit is sent again by the initialization
  // unit after the rollback, not from here. The bank unit makes the source
  // of the MRS that leaves normal mode the owner of that mode, and only the
  // owner can send the MRS that ends it.
  wire sw_enters_mode = ((sw_index == 3'd3) && (sw_opcode[2] || sw_opcode[4])) ||
      (((sw_index == 3'd1) || (sw_index == 3'd6)) && sw_opcode[7]);
  wire sw_resend = sw_win && !sw_pda && involved_reg[sw_rank];
  wire sw_leaves_pda = sw_win && sw_pda && (sw_index == 3'd3) && !sw_opcode[BIT_PDA];

  wire [RANKS-1:0] owner_train;
  wire [RANKS-1:0] owner_drift;
  wire [RANKS-1:0] owner_sw;
  wire owner_in_window = |(rank_enable & (train_win | drift_win));

  genvar r;
  generate
    for (r = 0; r < RANKS; r = r + 1) begin : g_owner
      assign owner_train[r] = (mode_owner[r*`SCD_SRC_W+:`SCD_SRC_W] == `SCD_SRC_TRAIN);
      assign owner_drift[r] = (mode_owner[r*`SCD_SRC_W+:`SCD_SRC_W] == `SCD_SRC_DRIFT);
      assign owner_sw[r]    = (mode_owner[r*`SCD_SRC_W+:`SCD_SRC_W] == `SCD_SRC_INIT);
    end
  endgenerate

  // ==========================================================================
  // Hand-over to the initialization unit
  // ==========================================================================
  // A software mode that the restore has ended is entered again with the
  // last software opcode of its register, rank by rank in the order MR3,
  // MR1, MR6. A software PDA MRS of the window follows, once its rank is
  // back in PDA mode, with the device mask of the original write.
  reg     [OWED_W-1:0] owed_pick;
  reg                  owed_any;
  reg     [RANK_W-1:0] owed_rank;
  reg     [       1:0] owed_mode;
  integer              owed_r;
  integer              owed_m;

  always @(*) begin
    owed_pick = {OWED_W{1'b0}};
    owed_any  = 1'b0;
    owed_rank = {RANK_W{1'b0}};
    owed_mode = 2'd0;
    for (owed_r = RANKS - 1; owed_r >= 0; owed_r = owed_r - 1) begin
      for (owed_m = MODES - 1; owed_m >= 0; owed_m = owed_m - 1) begin
        if (owed_reg[owed_r*MODES+owed_m]) begin
          owed_pick = {{(OWED_W - 1) {1'b0}}, 1'b1} << (owed_r * MODES + owed_m);
          owed_any  = 1'b1;
          owed_rank = owed_r[RANK_W-1:0];
          owed_mode = owed_m[1:0];
        end
      end
    end
  end

  wire [OPCODE_W-1:0] copy_mr3 = sw_copy_mr3[owed_rank*OPCODE_W+:OPCODE_W];
  wire [OPCODE_W-1:0] copy_mr1 = sw_copy_mr1[owed_rank*OPCODE_W+:OPCODE_W];
  wire [OPCODE_W-1:0] copy_mr6 = sw_copy_mr6[owed_rank*OPCODE_W+:OPCODE_W];
  wire [OPCODE_W-1:0] sw_rank_mr3 = sw_copy_mr3[sw_rank*OPCODE_W+:OPCODE_W];

  // A software PDA write that leaves PDA mode is sent again like any other
  // PDA write, so PDA mode is entered again first. Only PDA mode that
  // software itself entered is entered again.
  wire pda_left_first = sw_leaves_pda && (sw_rank == first_todo[0]) && sw_rank_mr3[BIT_PDA];
  wire pda_back = reenter_reg[sw_rank*MODES] && sw_rank_mr3[BIT_PDA];
  wire pda_owed = sw_win && sw_pda && involved_reg[sw_rank] && pda_back && !pda_handed_reg;
  wire hand = (state_reg == ST_HAND) && (owed_any || pda_owed);

  // A rank in PDA mode takes an MRS only with its PDA burst, so the MR3
  // restore then goes to every device through PDA. mode_pda is also set by
  // a change of PDA mode in the window, because a device that dropped that
  // MRS was left in the other mode. A device out of PDA mode takes the MRS
  // and ignores the burst.
  wire restore_pda = (state_reg == ST_RESTORE) && restore_reg[0] && mode_pda[rank_reg];

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  always @(*) begin
    state_next          = state_reg;
    anchor_next         = anchor_reg;
    parity_next         = parity_reg;
    rank_next           = rank_reg;
    todo_next           = todo_reg;
    involved_next       = involved_reg;
    wake_next           = wake_reg;
    wake_late_next      = wake_late_reg;
    restored_train_next = restored_train_reg;
    restored_drift_next = restored_drift_reg;
    restore_next        = restore_reg;
    wait_ck_next        = wait_ck_step;
    reenter_next        = reenter_reg;
    owed_next           = owed_reg;
    pda_handed_next     = pda_handed_reg;
    gear_redo_next      = gear_redo_reg;
    gear_done_next      = gear_done_reg;

    case (state_reg)
      ST_IDLE: begin
        if (start_new) begin
          state_next          = ST_CLASSIFY;
          anchor_next         = now;
          parity_next         = 1'b0;
          restored_train_next = {RANKS{1'b0}};
          restored_drift_next = {RANKS{1'b0}};
          reenter_next        = {OWED_W{1'b0}};
          owed_next           = {OWED_W{1'b0}};
          pda_handed_next     = 1'b0;
        end
      end

      // Only a write CRC pulse ends within the CRC limit, and both kinds wait
      // here for the end of the pulse, so nothing is placed while it is low.
      // A CRC pulse whose window holds a training or drift command is
      // recovered as a parity error. Their reads were discarded at the alert,
      // and the parity steps restore a mode they set before they restart.
      // A series already of the parity class stays one, whatever the width
      // of a later pulse, because its parity steps may be unfinished.
      ST_CLASSIFY: begin
        if (!crc_on || parity_reg) begin
          state_next  = ST_PAR_WAIT;
          parity_next = 1'b1;
        end else if (pulse_end) begin
          if ((par_on && (pulse_width > limit_crc)) || owner_in_window) begin
            state_next  = ST_PAR_WAIT;
            parity_next = 1'b1;
          end else begin
            state_next = ST_DRAIN;
          end
        end
      end

      ST_PAR_WAIT: begin
        if (alert_high && !pulse_low && pw_done) begin
          state_next    = ST_RANK_NEXT;
          todo_next     = involve;
          involved_next = involve;
          wake_next     = rank_enable & power_win;
        end
      end

      // Per rank: wake and mode restore, PRE-all, tRP, MR5, tMOD, REF if woken
      ST_RANK_NEXT: begin
        if (!any_todo) begin
          state_next = ST_DRAIN;
        end else begin
          rank_next             = first_todo[0];
          todo_next[first_todo] = 1'b0;
          restore_next          = restore_of_first;
          // The restore ends the owner's mode, so its owner is kept here.
          if (|restore_of_first) begin
            restored_train_next[first_todo] = owner_train[first_todo];
            restored_drift_next[first_todo] = owner_drift[first_todo];
            if (owner_sw[first_todo]) begin
              reenter_next[first_todo*MODES+:MODES] = reenter_reg[first_todo*MODES+:MODES] |
                  modes_of_first;
              owed_next[first_todo*MODES+:MODES] = owed_reg[first_todo*MODES+:MODES] |
                  modes_of_first;
            end
            if (pda_left_first) begin
              reenter_next[first_todo*MODES] = 1'b1;
              owed_next[first_todo*MODES]    = 1'b1;
            end
          end
          wake_late_next = wake_after_restore;
          gear_redo_next = gear_redo[first_todo];
          gear_done_next = 1'b0;
          if (wake_reg[first_todo] && !wake_after_restore) begin
            state_next = rank_cke[first_todo] ? ST_WAKE_PDE : ST_WAKE_EXIT;
          end else if (gear_start) begin
            state_next     = gear_sync_first[first_todo] ? ST_GEAR_WAIT : ST_GEAR_MRS;
            wait_ck_next   = t_sync_gear + PHASE_SLACK;
            gear_done_next = 1'b1;
          end else if (|restore_of_first[1:0]) begin
            state_next = ST_RESTORE;
          end else begin
            state_next = ST_PREA;
          end
        end
      end

      ST_WAKE_PDE: begin
        if (placed) begin
          state_next     = ST_WAKE_CKESR;
          wake_late_next = 1'b0;
          wait_ck_next   = t_ckesr + PHASE_SLACK;
        end
      end

      ST_WAKE_CKESR: begin
        if (wait_over) begin
          state_next = ST_WAKE_EXIT;
        end
      end

      ST_WAKE_EXIT: begin
        if (placed) begin
          state_next   = ST_WAKE_XS;
          wait_ck_next = t_exit + PHASE_SLACK;
        end
      end

      ST_WAKE_XS: begin
        if (wait_over) begin
          gear_redo_next = gear_redo[rank_reg];
          if (gear_start) begin
            state_next     = gear_sync_first[rank_reg] ? ST_GEAR_WAIT : ST_GEAR_MRS;
            wait_ck_next   = t_sync_gear + PHASE_SLACK;
            gear_done_next = 1'b1;
          end else begin
            state_next = (|restore_reg[1:0]) ? ST_RESTORE : ST_PREA;
          end
        end
      end

      // tSYNC_GEAR is waited before every sync pulse, because the first one
      // may follow a gear-down MR3 placed just before the alert. Commands
      // start on even CK in gear-down, so the pulse is an even number of CK
      // after the MR3, and the bank unit holds the rank for tCMD_GEAR after
      // it.
      ST_GEAR_MRS: begin
        if (placed) begin
          state_next     = ST_GEAR_WAIT;
          gear_redo_next = 1'b0;
          wait_ck_next   = t_sync_gear + PHASE_SLACK;
        end
      end

      ST_GEAR_WAIT: begin
        if (wait_over) begin
          state_next = ST_GEAR_SYNC;
        end
      end

      ST_GEAR_SYNC: begin
        if (placed) begin
          if (gear_redo_reg) begin
            state_next = ST_GEAR_MRS;
          end else begin
            state_next = (|restore_reg[1:0]) ? ST_RESTORE : ST_PREA;
          end
        end
      end

      // MR6 goes last, so restore_reg[2] in the last wait marks its restore
      ST_RESTORE: begin
        if (placed) begin
          if (restore_reg[0]) begin
            restore_next[0] = 1'b0;
          end else if (restore_reg[1]) begin
            restore_next[1] = 1'b0;
          end else begin
            restore_next[2] = 1'b0;
          end
          if (restore_pda) begin
            state_next   = ST_RESTORE_MOD;
            wait_ck_next = t_pda + PHASE_SLACK;
          end else if (restore_next == 3'd0) begin
            state_next   = ST_RESTORE_MOD;
            wait_ck_next = (restore_reg[2] ? t_vref_exit : t_mod) + PHASE_SLACK;
          end
        end
      end

      ST_RESTORE_MOD: begin
        if (wait_over) begin
          state_next = (|restore_reg) ? ST_RESTORE : wake_late_reg ? ST_WAKE_PDE : ST_PREA;
        end
      end

      ST_PREA: begin
        if (placed) begin
          state_next   = ST_TRP;
          wait_ck_next = t_rp + PHASE_SLACK;
        end
      end

      // MPR and write leveling take no PREA, so their restore comes first.
      // VREFDQ training takes activates, so a rank with only that mode gets
      // PREA before its MR6 restore and a second PREA after it.
      ST_TRP: begin
        if (wait_over) begin
          state_next = (|restore_reg) ? ST_RESTORE : ST_MR5;
        end
      end

      ST_MR5: begin
        if (placed) begin
          state_next   = ST_TMOD;
          wait_ck_next = t_mod + PHASE_SLACK;
        end
      end

      ST_TMOD: begin
        if (wait_over) begin
          state_next = wake_reg[rank_reg] ? ST_REF : ST_RANK_NEXT;
        end
      end

      ST_REF: begin
        if (placed) begin
          state_next = ST_RANK_NEXT;
        end
      end

      // Reads of the window were discarded at the alert. Their data drains
      // before the rollback, and a parity recovery then sends the second
      // PRE-all with parity checked again.
      ST_DRAIN: begin
        if (!rd_inflight) begin
          state_next = parity_reg ? ST_CLOSE_NEXT : ST_ROLLBACK;
          todo_next  = involved_reg;
        end
      end

      ST_CLOSE_NEXT: begin
        if (!any_todo) begin
          state_next   = (sw_resend && !sw_enters_mode) ? ST_SW_TRP : ST_HAND;
          rank_next    = sw_rank;
          wait_ck_next = t_rp + PHASE_SLACK;
        end else begin
          rank_next             = first_todo[0];
          todo_next[first_todo] = 1'b0;
          state_next            = ST_CLOSE;
        end
      end

      ST_CLOSE: begin
        if (placed) begin
          state_next = ST_CLOSE_NEXT;
        end
      end

      ST_SW_TRP: begin
        if (wait_over) begin
          state_next = ST_SW_MRS;
        end
      end

      ST_SW_MRS: begin
        if (placed) begin
          state_next   = ST_SW_MOD;
          wait_ck_next = t_mod + PHASE_SLACK;
        end
      end

      ST_SW_MOD: begin
        if (wait_over) begin
          state_next = ST_HAND;
        end
      end

      // One MRS per clock, the PDA MRS last
      ST_HAND: begin
        if (owed_any) begin
          owed_next = owed_reg & ~owed_pick;
        end else if (pda_owed) begin
          pda_handed_next = 1'b1;
        end else begin
          state_next = ST_ROLLBACK;
        end
      end

      ST_ROLLBACK: begin
        state_next = ST_IDLE;
      end

      default: state_next = ST_IDLE;
    endcase

    // A new alert restarts the recovery at the freeze once the request in
    // flight has been placed. The window keeps the first anchor, because
    // it starts earlier and so covers both alerts.
    if (restart_any && !request_open) begin
      state_next = ST_CLASSIFY;
    end
  end

  // ==========================================================================
  // Consecutive replays
  // ==========================================================================
  // A replay whose alert starts within CRC_WIN clocks of the previous
  // rollback is consecutive to it. The gap is CRC_WIN in the clock after the
  // rollback and 0 from CRC_WIN + 1 clocks after it, so an alert in that
  // clock already starts a new series.
  wire rollback = (state_reg == ST_ROLLBACK) && !restart_any;

  always @(*) begin
    run_next = replay_run;
    gap_next = gap_reg;
    if (rollback) begin
      run_next = (replay_run == 8'hFF) ? replay_run : replay_run + 8'd1;
      gap_next = cfg_crc_win;
    end else if (idle) begin
      if (gap_reg != 8'd0) begin
        gap_next = gap_reg - 8'd1;
      end else begin
        run_next = 8'd0;
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg          <= ST_IDLE;
      anchor_reg         <= {TIME_W{1'b0}};
      parity_reg         <= 1'b0;
      restart_reg        <= 1'b0;
      pw_ck_reg          <= {PW_W{1'b0}};
      rank_reg           <= 1'b0;
      todo_reg           <= {RANKS{1'b0}};
      involved_reg       <= {RANKS{1'b0}};
      wake_reg           <= {RANKS{1'b0}};
      wake_late_reg      <= 1'b0;
      restored_train_reg <= {RANKS{1'b0}};
      restored_drift_reg <= {RANKS{1'b0}};
      restore_reg        <= 3'd0;
      reenter_reg        <= {OWED_W{1'b0}};
      owed_reg           <= {OWED_W{1'b0}};
      pda_handed_reg     <= 1'b0;
      gear_redo_reg      <= 1'b0;
      gear_done_reg      <= 1'b0;
      wait_ck_reg        <= 16'd0;
      replay_run         <= 8'd0;
      gap_reg            <= 8'd0;
    end else begin
      state_reg          <= state_next;
      anchor_reg         <= anchor_next;
      parity_reg         <= parity_next;
      restart_reg        <= restart_any && request_open;
      rank_reg           <= rank_next;
      todo_reg           <= todo_next;
      involved_reg       <= involved_next;
      wake_reg           <= wake_next;
      wake_late_reg      <= wake_late_next;
      restored_train_reg <= restored_train_next;
      restored_drift_reg <= restored_drift_next;
      restore_reg        <= restore_next;
      reenter_reg        <= reenter_next;
      owed_reg           <= owed_next;
      pda_handed_reg     <= pda_handed_next;
      gear_redo_reg      <= gear_redo_next;
      gear_done_reg      <= gear_done_next;
      wait_ck_reg        <= wait_ck_next;
      replay_run         <= run_next;
      gap_reg            <= gap_next;
      if (pulse_start) begin
        pw_ck_reg <= CK_PER_CLOCK[PW_W-1:0];
      end else if (pw_ck_reg < {PW_W{1'b1}} - CK_PER_CLOCK[PW_W-1:0]) begin
        pw_ck_reg <= pw_ck_reg + CK_PER_CLOCK[PW_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================
  wire [2:0] restore_index = restore_reg[0] ? 3'd3 : restore_reg[1] ? 3'd1 : 3'd6;
  wire [OPCODE_W-1:0] mr5_opcode = opcode_of(
      cfg_mr, rank_reg, 3'd5
  ) & ~({{(OPCODE_W - 1) {1'b0}}, 1'b1} << BIT_PAR_STATUS);

  always @(*) begin
    m_mnt_valid = 1'b1;
    m_mnt_cmd   = `SCD_CMD_NOP;
    m_mnt_bg    = {`SCD_BG_W{1'b0}};
    m_mnt_ba    = {`SCD_BA_W{1'b0}};
    m_mnt_addr  = {ADDR_W{1'b0}};
    case (state_reg)
      ST_WAKE_PDE:  m_mnt_cmd = `SCD_CMD_PDE;
      ST_WAKE_EXIT: m_mnt_cmd = rank_sleep[rank_reg] ? `SCD_CMD_SRX : `SCD_CMD_PDX;
      ST_RESTORE: begin
        m_mnt_cmd  = `SCD_CMD_MRS;
        m_mnt_bg   = {1'b0, restore_index[2]};
        m_mnt_ba   = restore_index[1:0];
        m_mnt_addr = opcode_of(cfg_mr, rank_reg, restore_index);
      end
      ST_PREA, ST_CLOSE: begin
        m_mnt_cmd       = `SCD_CMD_PREA;
        m_mnt_addr[A10] = 1'b1;
      end
      ST_MR5: begin
        m_mnt_cmd  = `SCD_CMD_MRS;
        m_mnt_bg   = 2'b01;
        m_mnt_ba   = 2'b01;
        m_mnt_addr = mr5_opcode;
      end
      ST_REF:       m_mnt_cmd = `SCD_CMD_REF;
      ST_GEAR_MRS: begin
        m_mnt_cmd  = `SCD_CMD_MRS;
        m_mnt_bg   = {1'b0, MR_GEAR[2]};
        m_mnt_ba   = MR_GEAR[1:0];
        m_mnt_addr = opcode_of(cfg_mr, rank_reg, MR_GEAR);
      end
      ST_GEAR_SYNC: m_mnt_cmd = `SCD_CMD_NOP;
      ST_SW_MRS: begin
        m_mnt_cmd  = `SCD_CMD_MRS;
        m_mnt_bg   = {1'b0, sw_index[2]};
        m_mnt_ba   = sw_index[1:0];
        m_mnt_addr = sw_opcode;
      end
      default:      m_mnt_valid = 1'b0;
    endcase
  end

  assign m_mnt_rank = rank_reg;

  // The gear-down MR3 goes out in 1N form
  wire gear_mrs = (state_reg == ST_GEAR_MRS);

  assign m_mnt_tag = ({{(`SCD_TAG_W - 1) {1'b0}}, restore_pda} << `SCD_TAG_PDA) |
      ({{(`SCD_TAG_W - 1) {1'b0}}, gear_mrs} << `SCD_TAG_GEAR);

  // ==========================================================================
  // Outputs
  // ==========================================================================
  wire [       7:0] wr_win = (crc_on && (cfg_crc_win > cfg_par_win)) ? cfg_crc_win : cfg_par_win;
  wire              par_done = rollback && parity_reg;

  // Window start. The discard is raised while idle, in the clock that loads
  // the anchor, so it counts from now. The rollback comes later and counts
  // from the anchor. Both are the same start, T0 less the window.
  wire [TIME_W-1:0] window_anchor = idle ? now : anchor_reg;
  wire [TIME_W-1:0] par_since = window_anchor - {{(TIME_W - 8) {1'b0}}, cfg_par_win};

  assign freeze = !idle || start_new;
  assign busy = !idle;
  assign snap = pulse_start && replay_on;
  assign collect = !idle;
  assign clear = rollback;
  assign rb_req = rollback;
  assign rb_rd_since = par_since;
  assign rb_wr_since = anchor_reg - {{(TIME_W - 8) {1'b0}}, wr_win};
  assign redo_ref = par_done ? (ref_win & rank_enable) : {RANKS{1'b0}};
  assign redo_zqcs = par_done ? (zqcs_win & rank_enable) : {RANKS{1'b0}};
  assign init_redo_valid = par_done && init_win && init_busy;
  assign init_redo_index = init_index;
  assign sw_redo_valid = hand;
  assign sw_redo_rank = owed_any ? owed_rank[0] : sw_rank;
  assign sw_redo_index    = !owed_any ? sw_index : (owed_mode == 2'd0) ? 3'd3 :
                            (owed_mode == 2'd1) ? 3'd1 : 3'd6;
  assign sw_redo_opcode   = !owed_any ? sw_opcode : (owed_mode == 2'd0) ? copy_mr3 :
                            (owed_mode == 2'd1) ? copy_mr1 : copy_mr6;
  assign sw_redo_pda = !owed_any;
  assign sw_redo_mask = sw_mask;
  assign train_restart    = par_done ? (rank_enable & (train_win | restored_train_reg))
                                     : {RANKS{1'b0}};
  assign drift_restart    = par_done ? (rank_enable & (drift_win | restored_drift_reg))
                                     : {RANKS{1'b0}};
  assign int_par_replay = par_done;
  assign int_crc_replay = rollback && !parity_reg;
  assign int_replay_limit = rollback && (run_next == cfg_replay_limit) && (replay_run != run_next);

  // Reads of the window are discarded at the alert, whatever its class. The
  // data path releases a line once the parity window has passed since its
  // issue, which is no later than this clock for the oldest read of the
  // window.
  assign discard_valid = start_new;

  // Discard window start
  // The start goes through the read tag walk of the data path in the same
  // clock, so it leaves from a register. A discard is raised only while
  // idle, where the start is the current time less the window, so the
  // register loads the time and window of the next clock. The time holds at
  // zero in reset.
  reg [TIME_W-1:0] discard_since_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      discard_since_reg <= {TIME_W{1'b0}} - {{(TIME_W - 8) {1'b0}}, cfg_par_win_next};
    end else begin
      discard_since_reg <= now + 1'b1 - {{(TIME_W - 8) {1'b0}}, cfg_par_win_next};
    end
  end

  assign discard_since = discard_since_reg;

endmodule
