// ============================================================================
// scd_drift.v : periodic read capture re-centering
// ============================================================================
`include "scd_defs.vh"

module scd_drift #(
    parameter RANKS = 2
) (
    input wire                      clk,
    input wire                      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // buses read in part
    input wire [`SCD_CFG_TIM_W-1:0] cfg_tim,
    input wire [ `SCD_CFG_MR_W-1:0] cfg_mr,
    input wire [   `SCD_FEAT_W-1:0] cfg_feat,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                      train_done,
    input wire [         RANKS-1:0] maint_ok,
    input wire [         RANKS-1:0] maint_abort,
    input wire [         RANKS-1:0] drift_restart,
    input wire                      halt,
    input wire [               7:0] trn_settle,

    // slot bus
    /* verilator lint_off UNUSEDSIGNAL */  // reads are counted at the port
    input wire [           `SCD_PHASES-1:0] slot_valid,
    input wire [`SCD_PHASES*`SCD_CMD_W-1:0] slot_cmd,
    input wire [           `SCD_PHASES-1:0] slot_rank,
    input wire [`SCD_PHASES*`SCD_SRC_W-1:0] slot_src,
    /* verilator lint_on UNUSEDSIGNAL */

    // maintenance reads
    input wire                         mrd_valid,
    input wire [       `SCD_SRC_W-1:0] mrd_src,
    input wire [     `SCD_BURST_W-1:0] mrd_data,
    input wire [`SCD_BURST_MASK_W-1:0] mrd_dbi_n,

    // maintenance port
    output wire                        m_mnt_valid,
    output wire [      `SCD_CMD_W-1:0] m_mnt_cmd,
    output wire                        m_mnt_rank,
    output wire [       `SCD_BG_W-1:0] m_mnt_bg,
    output wire [       `SCD_BA_W-1:0] m_mnt_ba,
    output wire [`SCD_DRAM_ADDR_W-1:0] m_mnt_addr,
    output wire [      `SCD_TAG_W-1:0] m_mnt_tag,
    input  wire                        m_mnt_ready,

    // PHY tap port
    output wire       m_tap_valid,
    input  wire       m_tap_ready,
    output wire       m_tap_rank,
    output wire [3:0] m_tap_lane,
    output wire [3:0] m_tap_bit,
    output wire [2:0] m_tap_kind,
    output wire [7:0] m_tap_value,

    // registers
    input  wire                       trn_reg_wr,
    input  wire [`SCD_APB_ADDR_W-1:0] xreg_addr,
    input  wire [               31:0] xreg_wdata,
    output reg  [               31:0] drift_reg_rdata,
    output reg                        drift_reg_hit,

    output wire [RANKS-1:0] drift_busy,
    output reg  [RANKS-1:0] drift_hold
);

  // ==========================================================================
  // Sizes and codes
  // ==========================================================================
  localparam LANES = `SCD_DQ_BYTES;
  localparam BITS = `SCD_DQ_W;
  localparam BEATS = `SCD_BEATS;
  localparam OPCODE_W = `SCD_MR_OPCODE_W;
  localparam MR_FIELD_W = 32;
  localparam MR_COUNT = 7;
  localparam A2 = 2;
  localparam A4 = 4;

  localparam [2:0] KIND_RDOFS = 3'd4;
  localparam [2:0] KIND_PROBE = 3'd5;
  localparam [3:0] EVERY = 4'hF;

  localparam STATE_W = 4;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_WAIT_OK = 4'd1;
  localparam [3:0] ST_PREA = 4'd2;
  localparam [3:0] ST_ENTRY = 4'd3;
  localparam [3:0] ST_PROBE = 4'd4;
  localparam [3:0] ST_READ = 4'd5;
  localparam [3:0] ST_DATA = 4'd6;
  localparam [3:0] ST_DRAIN = 4'd7;
  localparam [3:0] ST_ZERO = 4'd8;
  localparam [3:0] ST_EXIT = 4'd9;
  localparam [3:0] ST_RELEASE = 4'd10;
  localparam [3:0] ST_MEDIAN = 4'd11;
  localparam [3:0] ST_UPDATE = 4'd12;
  localparam [3:0] ST_WAIT = 4'd13;
  localparam [3:0] ST_DECIDE = 4'd14;
  localparam [3:0] ST_HALT = 4'd15;

  // Reason of an abort
  localparam [1:0] STOP_NONE = 2'd0;
  localparam [1:0] STOP_MAINT = 2'd1;
  localparam [1:0] STOP_RESTART = 2'd2;
  localparam [1:0] STOP_TRAIN = 2'd3;

  localparam [11:0] OFS_CFG = 12'h700;
  localparam [11:0] OFS_CFG1 = 12'h704;
  localparam [11:0] OFS_STATUS = 12'h708;
  localparam [31:0] RESET_CFG = 32'h03E8_0C0A;
  localparam [31:0] RESET_CFG1 = 32'h0304_4055;

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg [31:0] cfg_reg;
  reg [31:0] cfg1_reg;
  reg [ 7:0] aborts_reg;
  reg [ 7:0] updates_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_reg  <= RESET_CFG;
      cfg1_reg <= RESET_CFG1;
    end else if (trn_reg_wr && (xreg_addr == OFS_CFG)) begin
      cfg_reg <= xreg_wdata & 32'hFFFF_0F0F;
    end else if (trn_reg_wr && (xreg_addr == OFS_CFG1)) begin
      cfg1_reg <= xreg_wdata & 32'h0FFF_FFFF;
    end
  end

  wire        enabled = cfg_reg[0] && cfg_feat[`SCD_FEAT_DRIFT];
  wire [ 2:0] meas_count = (cfg_reg[3:1] == 3'd0) ? 3'd1 : cfg_reg[3:1];
  wire [ 3:0] range = cfg_reg[11:8];
  wire [15:0] interval = cfg_reg[31:16];
  wire [ 7:0] pattern = cfg1_reg[7:0];
  wire [ 7:0] rd_timeout = cfg1_reg[15:8];
  wire [ 7:0] settle = cfg1_reg[23:16];
  wire [ 3:0] samples = (cfg1_reg[27:24] == 4'd0) ? 4'd1 : cfg1_reg[27:24];

  wire        two_ranks = (RANKS > 1) && cfg_feat[`SCD_FEAT_TWO_RANKS];

  // tMOD in controller clocks, rounded up
  wire [ 8:0] mod_sum = {1'b0, cfg_tim[`SCD_TIM_MOD]} + 9'd3;
  wire [ 8:0] wait_mod = mod_sum >> 2;

  // The error unit restores MR3 ahead of its first PREA when the parity
  // window holds an MPR exit, and that MRS needs every bank closed. The rank
  // is therefore kept from traffic until the exit is older than the longest
  // parity window (15 clocks) and the alert clock.
  localparam [8:0] EXIT_HOLD = 9'd16;
  wire [8:0] wait_exit = (wait_mod > EXIT_HOLD) ? wait_mod : EXIT_HOLD;

  // Two refresh intervals in clocks, the longest hold of a rank
  wire [1:0] fgr = cfg_feat[`SCD_FEAT_FGR];
  wire [1:0] fgr_shift = (fgr == `SCD_FGR_2X) ? 2'd1 : (fgr == `SCD_FGR_4X) ? 2'd2 : 2'd0;
  wire [15:0] refi = cfg_tim[`SCD_TIM_REFI] >> fgr_shift;
  wire [15:0] hold_limit = refi >> 1;
  wire hold_timed = cfg_feat[`SCD_FEAT_REF] && (refi != 16'd0);

  // ==========================================================================
  // MPR entry and exit from the active MR3 copy
  // ==========================================================================
  reg rank_reg;
  wire [3:0] mr3_field = (rank_reg ? MR_COUNT[3:0] : 4'd0) + 4'd3;
  wire [OPCODE_W-1:0] mr3_copy = cfg_mr[mr3_field*MR_FIELD_W+:OPCODE_W];
  wire [OPCODE_W-1:0] mr3_normal = mr3_copy & ~(18'd1 << A2) & ~(18'd1 << A4);
  wire [OPCODE_W-1:0] mr3_mpr = (mr3_normal & ~18'h01803) | (18'd1 << A2);

  // ==========================================================================
  // Lane compare against the MPR pattern
  // ==========================================================================
  wire mrd_hit = mrd_valid && (mrd_src == `SCD_SRC_DRIFT);
  reg [LANES-1:0] lane_ok;
  integer e;
  integer b;

  always @(*) begin
    lane_ok = {LANES{1'b1}};
    for (e = 0; e < BITS; e = e + 1) begin
      for (b = 0; b < BEATS; b = b + 1) begin
        if ((mrd_data[b*BITS+e] ^ ~mrd_dbi_n[b*LANES+e/8]) != pattern[7-b]) begin
          lane_ok[e/8] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Sequencer state
  // ==========================================================================
  reg [3:0] state_reg;
  reg [3:0] return_reg;
  reg [8:0] wait_reg;
  reg [19:0] interval_reg;
  reg [2:0] meas_reg;
  reg [2:0] candidate_reg;
  reg [3:0] lane_reg;
  reg signed [5:0] offset_reg;
  reg [7:0] timer_reg;
  reg [4:0] read_out_reg;
  reg [3:0] issued_reg;
  reg mpr_on_reg;
  reg probe_dirty_reg;
  reg complete_reg;
  reg [1:0] stop_reg;
  reg [RANKS-1:0] busy_reg;
  reg restart_reg;
  reg [15:0] held_reg;
  reg [RANKS-1:0] ref_wait_reg;
  reg redo_reg;

  reg mnt_valid_reg;
  reg [`SCD_CMD_W-1:0] mnt_cmd_reg;
  reg [`SCD_DRAM_ADDR_W-1:0] mnt_addr_reg;
  reg [`SCD_BG_W-1:0] mnt_bg_reg;
  reg [`SCD_BA_W-1:0] mnt_ba_reg;
  wire mnt_fire = mnt_valid_reg && m_mnt_ready;

  reg tap_valid_reg;
  reg tap_rank_reg;
  reg [3:0] tap_lane_reg;
  reg [3:0] tap_bit_reg;
  reg [2:0] tap_kind_reg;
  reg [7:0] tap_value_reg;
  wire tap_fire = tap_valid_reg && m_tap_ready;

  // Read offsets per rank and lane
  reg signed [7:0] rdofs_reg[0:2*LANES-1];

  wire signed [5:0] range_signed = {2'b00, range};
  wire offset_last = (offset_reg == range_signed);
  wire offset_end = (offset_reg == -range_signed) || offset_last;
  wire measuring = (state_reg >= ST_PREA) && (state_reg <= ST_DATA);
  wire waiting_in_measure = (state_reg == ST_WAIT) && (return_reg >= ST_PREA)
                            && (return_reg <= ST_DATA);
  wire open_measure = busy_reg[rank_reg] && (measuring || waiting_in_measure);
  wire stop_now = open_measure && (stop_reg != STOP_NONE) && !mnt_valid_reg && !tap_valid_reg;
  wire held_out = hold_timed && (held_reg >= hold_limit);

  // A halt ends the measurement once a tap write under way has completed
  wire halt_now = halt && !tap_valid_reg && (state_reg != ST_HALT);

  // Nothing new is placed once a stop is asked. A restart after a mode
  // restore comes when MR3 is already back to normal, so a PROBE write or MPR
  // read started in that clock would land outside MPR mode.
  wire stop_asked = !train_done || maint_abort[rank_reg] || held_out || restart_reg
                    || drift_restart[rank_reg];
  wire stop_pending = open_measure && ((stop_reg != STOP_NONE) || stop_asked);

  // Lane trackers
  wire sweep_clear = (state_reg == ST_ENTRY) && mnt_fire;
  wire read_fire = mnt_fire && (mnt_cmd_reg == `SCD_CMD_RD);
  wire mrd_ours = mrd_hit && (read_out_reg != 5'd0);
  wire sample_valid = ((state_reg == ST_READ) || (state_reg == ST_DATA)) && mrd_ours;
  wire        data_done = (read_out_reg == 5'd0) || ((read_out_reg == 5'd1) && mrd_ours)
                          || (timer_reg == 8'd0);
  wire decide = (state_reg == ST_DECIDE);
  wire store = (state_reg == ST_RELEASE) && complete_reg;
  wire discard_all = (state_reg == ST_IDLE) || (state_reg == ST_HALT);
  wire median_step = (state_reg == ST_MEDIAN);
  wire signed [5:0] medians[0:LANES-1];
  wire [LANES-1:0] median_valid;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      scd_drift_lane #(
          .MEAS_MAX(7)
      ) u_lane (
          .clk             (clk),
          .rst_n           (rst_n),
          .sweep_clear     (sweep_clear),
          .sample_valid    (sample_valid),
          .sample_pass     (lane_ok[g]),
          .samples         (samples),
          .decide          (decide),
          .offset          (offset_reg),
          .offset_end      (offset_end),
          .store           (store),
          .store_slot      (meas_reg),
          .discard_all     (discard_all),
          .meas_count      (meas_count),
          .median_step     (median_step),
          .candidate       (candidate_reg),
          .median_reg      (medians[g]),
          .median_valid_reg(median_valid[g])
      );
    end
  endgenerate

  // One-tap move of the lane under update
  wire [4:0] ofs_slot = (rank_reg ? 5'd9 : 5'd0) + {1'b0, lane_reg};
  wire signed [7:0] ofs_now = rdofs_reg[ofs_slot];
  wire signed [5:0] median_now = medians[lane_reg];
  wire move_up = median_valid[lane_reg] && (median_now > 6'sd0) && (ofs_now != 8'sd127);
  wire move_down = median_valid[lane_reg] && (median_now < 6'sd0) && (ofs_now != -8'sd128);
  wire signed [7:0] ofs_moved = move_up ? ofs_now + 8'sd1 : ofs_now - 8'sd1;

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  task mnt_load;
    input [`SCD_CMD_W-1:0] cmd;
    input [`SCD_DRAM_ADDR_W-1:0] addr;
    input [2:0] mr;
    begin
      if (!mnt_valid_reg) begin
        mnt_valid_reg <= 1'b1;
        mnt_cmd_reg   <= cmd;
        mnt_addr_reg  <= addr;
        mnt_bg_reg    <= {1'b0, mr[2]};
        mnt_ba_reg    <= mr[1:0];
      end
    end
  endtask

  `include "scd_train_tasks.vh"

  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= ST_IDLE;
      return_reg      <= ST_IDLE;
      wait_reg        <= 9'd0;
      interval_reg    <= 20'd0;
      meas_reg        <= 3'd0;
      candidate_reg   <= 3'd0;
      lane_reg        <= 4'd0;
      offset_reg      <= 6'sd0;
      timer_reg       <= 8'd0;
      read_out_reg    <= 5'd0;
      issued_reg      <= 4'd0;
      mpr_on_reg      <= 1'b0;
      probe_dirty_reg <= 1'b0;
      complete_reg    <= 1'b0;
      stop_reg        <= STOP_NONE;
      busy_reg        <= {RANKS{1'b0}};
      restart_reg     <= 1'b0;
      held_reg        <= 16'd0;
      ref_wait_reg    <= {RANKS{1'b0}};
      redo_reg        <= 1'b0;
      rank_reg        <= 1'b0;
      aborts_reg      <= 8'd0;
      updates_reg     <= 8'd0;
      mnt_valid_reg   <= 1'b0;
      mnt_cmd_reg     <= `SCD_CMD_NOP;
      mnt_addr_reg    <= {`SCD_DRAM_ADDR_W{1'b0}};
      mnt_bg_reg      <= {`SCD_BG_W{1'b0}};
      mnt_ba_reg      <= {`SCD_BA_W{1'b0}};
      tap_valid_reg   <= 1'b0;
      tap_rank_reg    <= 1'b0;
      tap_lane_reg    <= 4'd0;
      tap_bit_reg     <= 4'd0;
      tap_kind_reg    <= 3'd0;
      tap_value_reg   <= 8'd0;
      for (slot = 0; slot < 2 * LANES; slot = slot + 1) begin
        rdofs_reg[slot] <= 8'sd0;
      end
    end else begin
      if (mnt_fire) begin
        mnt_valid_reg <= 1'b0;
      end
      if (tap_fire) begin
        tap_valid_reg <= 1'b0;
      end

      // Outstanding MPR read
      if (read_fire && !mrd_ours) begin
        read_out_reg <= read_out_reg + 5'd1;
      end else if (!read_fire && mrd_ours) begin
        read_out_reg <= read_out_reg - 5'd1;
      end

      // A measurement that has held its rank for two refresh intervals is
      // stopped like one hit by an urgent REF, because the refresh unit would
      // otherwise let it run until the postponement limit and leave the rank
      // that far behind.
      if (!busy_reg[rank_reg]) begin
        held_reg <= 16'd0;
      end else if (!held_out) begin
        held_reg <= held_reg + 16'd1;
      end

      // A rank released at the hold limit is taken again only after the
      // refresh unit has closed its window once. Drift's own commands count as
      // traffic there for a few clocks after the release, so maint_ok can
      // still be high while REFs are owed.
      ref_wait_reg <= ref_wait_reg & maint_ok;

      // Abort requests of an open measurement
      if (drift_restart[rank_reg] && busy_reg[rank_reg]) begin
        restart_reg <= 1'b1;
      end

      // A restart withdraws a waiting command. After a mode restore MR3 is
      // already back to normal, so an MPR read left waiting would never be
      // accepted.
      if (drift_restart[rank_reg] && open_measure && !m_mnt_ready) begin
        mnt_valid_reg <= 1'b0;
      end
      if (open_measure && (stop_reg == STOP_NONE)) begin
        if (!train_done) begin
          stop_reg <= STOP_TRAIN;
        end else if (maint_abort[rank_reg] || held_out) begin
          stop_reg <= STOP_MAINT;
        end else if (restart_reg || drift_restart[rank_reg]) begin
          stop_reg    <= STOP_RESTART;
          restart_reg <= 1'b0;
        end
      end

      // The restart resets the devices, so nothing more is placed and only
      // PROBE is written back to 0 on the PHY.
      if (halt_now) begin
        interval_reg  <= 20'd0;
        meas_reg      <= 3'd0;
        candidate_reg <= 3'd0;
        lane_reg      <= 4'd0;
        offset_reg    <= 6'sd0;
        timer_reg     <= 8'd0;
        read_out_reg  <= 5'd0;
        issued_reg    <= 4'd0;
        complete_reg  <= 1'b0;
        stop_reg      <= STOP_NONE;
        restart_reg   <= 1'b0;
        ref_wait_reg  <= {RANKS{1'b0}};
        redo_reg      <= 1'b0;
        wait_reg      <= 9'd0;
        return_reg    <= ST_IDLE;
        state_reg     <= ST_HALT;
      end else if (stop_now) begin
        timer_reg <= rd_timeout;
        state_reg <= ST_DRAIN;
      end else begin
        case (state_reg)
          ST_IDLE: begin
            meas_reg <= 3'd0;
            rank_reg <= 1'b0;
            if (!enabled || !train_done) begin
              interval_reg <= 20'd0;
              ref_wait_reg <= {RANKS{1'b0}};
            end else if (interval_reg >= {interval, 4'h0}) begin
              interval_reg <= 20'd0;
              state_reg    <= ST_WAIT_OK;
            end else begin
              interval_reg <= interval_reg + 20'd1;
            end
          end

          // Frozen while the refresh unit gives no window
          ST_WAIT_OK: begin
            complete_reg <= 1'b0;
            stop_reg     <= STOP_NONE;
            restart_reg  <= 1'b0;
            if (!enabled || !train_done) begin
              state_reg <= ST_IDLE;
            end else if (maint_ok[rank_reg] && !maint_abort[rank_reg]
                         && !ref_wait_reg[rank_reg]) begin
              busy_reg[rank_reg] <= 1'b1;
              state_reg          <= ST_PREA;
            end
          end

          ST_PREA: begin
            redo_reg <= 1'b0;
            if (mnt_fire) begin
              state_reg <= ST_ENTRY;
            end else if (!stop_pending) begin
              mnt_load(`SCD_CMD_PREA, 18'd1 << 10, 3'd0);
            end
          end

          ST_ENTRY: begin
            offset_reg <= -range_signed;
            if (mnt_fire) begin
              mpr_on_reg <= 1'b1;
              wait_then(wait_mod, ST_PROBE);
            end else if (!stop_pending) begin
              mnt_load(`SCD_CMD_MRS, mr3_mpr, 3'd3);
            end
          end

          ST_PROBE: begin
            if (tap_fire) begin
              probe_dirty_reg <= 1'b1;
              wait_then({1'b0, settle}, ST_READ);
            end else if (!stop_pending) begin
              tap_load(EVERY, EVERY, KIND_PROBE, {{2{offset_reg[5]}}, offset_reg});
            end
          end

          ST_READ: begin
            timer_reg <= rd_timeout;
            if (mnt_fire) begin
              issued_reg <= issued_reg + 4'd1;
              if (issued_reg + 4'd1 >= samples) begin
                state_reg <= ST_DATA;
              end
            end else if (!stop_pending) begin
              mnt_load(`SCD_CMD_RD, 18'd0, 3'd0);
            end
          end

          // A missing burst counts as a failing read on every lane
          ST_DATA: begin
            issued_reg <= 4'd0;
            if (data_done) begin
              if (timer_reg == 8'd0) begin
                read_out_reg <= 5'd0;
              end
              state_reg <= ST_DECIDE;
            end else if (mrd_ours) begin
              timer_reg <= rd_timeout;
            end else begin
              timer_reg <= timer_reg - 8'd1;
            end
          end

          ST_DECIDE: begin
            if (offset_last) begin
              complete_reg <= 1'b1;
              state_reg    <= ST_ZERO;
            end else begin
              offset_reg <= offset_reg + 6'sd1;
              state_reg  <= ST_PROBE;
            end
          end

          // An aborted measurement waits for its read, writes PROBE back to
          // 0 and leaves MPR mode. A restart leaves it too before the PREA,
          // because a read fault restarts the measurement with MPR mode still
          // on, while after a mode restore the exit MRS only repeats the
          // restored MR3. Training waits for the release before it takes the
          // tap port, so the PROBE write of a training stop has the port.
          ST_DRAIN: begin
            issued_reg <= 4'd0;
            if ((read_out_reg == 5'd0) || (timer_reg == 8'd0)) begin
              read_out_reg <= 5'd0;
              if (stop_reg == STOP_RESTART) begin
                redo_reg  <= 1'b1;
                stop_reg  <= STOP_NONE;
                state_reg <= probe_dirty_reg ? ST_ZERO : mpr_on_reg ? ST_EXIT : ST_PREA;
              end else if (probe_dirty_reg) begin
                state_reg <= ST_ZERO;
              end else if (mpr_on_reg) begin
                state_reg <= ST_EXIT;
              end else begin
                state_reg <= ST_RELEASE;
              end
            end else begin
              timer_reg <= timer_reg - 8'd1;
            end
          end

          // The PHY may take the settle time to apply PROBE, and the reads
          // after the release or the restart must not see the old offset.
          ST_ZERO: begin
            if (tap_fire) begin
              probe_dirty_reg <= 1'b0;
              wait_then({1'b0, trn_settle}, mpr_on_reg ? ST_EXIT : redo_reg ? ST_PREA : ST_RELEASE);
            end else begin
              tap_load(EVERY, EVERY, KIND_PROBE, 8'd0);
            end
          end

          ST_EXIT: begin
            if (mnt_fire) begin
              mpr_on_reg <= 1'b0;
              wait_then(wait_exit, redo_reg ? ST_PREA : ST_RELEASE);
            end else begin
              mnt_load(`SCD_CMD_MRS, mr3_normal, 3'd3);
            end
          end

          ST_RELEASE: begin
            busy_reg[rank_reg] <= 1'b0;
            stop_reg           <= STOP_NONE;
            if (held_out) begin
              ref_wait_reg[rank_reg] <= 1'b1;
            end
            if (!complete_reg) begin
              aborts_reg <= aborts_reg + 8'd1;
              state_reg  <= (stop_reg == STOP_TRAIN) ? ST_IDLE : ST_WAIT_OK;
            end else if (meas_reg + 3'd1 >= meas_count) begin
              candidate_reg <= 3'd0;
              state_reg     <= ST_MEDIAN;
            end else begin
              meas_reg  <= meas_reg + 3'd1;
              state_reg <= ST_WAIT_OK;
            end
          end

          ST_MEDIAN: begin
            candidate_reg <= candidate_reg + 3'd1;
            lane_reg      <= 4'd0;
            if (candidate_reg + 3'd1 >= meas_count) begin
              state_reg <= ST_UPDATE;
            end
          end

          // At most one tap per lane and update
          ST_UPDATE: begin
            if (!train_done && !tap_valid_reg) begin
              state_reg <= ST_IDLE;
            end else if (tap_fire || (!tap_valid_reg && !move_up && !move_down)) begin
              if (tap_fire) begin
                rdofs_reg[ofs_slot] <= ofs_moved;
                updates_reg         <= updates_reg + 8'd1;
              end
              lane_reg <= lane_reg + 4'd1;
              if (lane_reg == LANES - 1) begin
                meas_reg <= 3'd0;
                if (!rank_reg && two_ranks) begin
                  rank_reg  <= 1'b1;
                  state_reg <= ST_WAIT_OK;
                end else begin
                  state_reg <= ST_IDLE;
                end
              end
            end else begin
              tap_load(lane_reg, EVERY, KIND_RDOFS, ofs_moved);
            end
          end

          ST_WAIT: begin
            if (wait_reg <= 9'd1) begin
              state_reg <= return_reg;
            end else begin
              wait_reg <= wait_reg - 9'd1;
            end
          end

          // PROBE of the held rank back to 0, then idle until the restart
          ST_HALT: begin
            stop_reg     <= STOP_NONE;
            restart_reg  <= 1'b0;
            ref_wait_reg <= {RANKS{1'b0}};
            if (tap_fire) begin
              probe_dirty_reg    <= 1'b0;
              mpr_on_reg         <= 1'b0;
              busy_reg[rank_reg] <= 1'b0;
              rank_reg           <= 1'b0;
            end else if (busy_reg[rank_reg]) begin
              tap_load(EVERY, EVERY, KIND_PROBE, 8'd0);
            end else if (!halt) begin
              rank_reg  <= 1'b0;
              state_reg <= ST_IDLE;
            end
          end

          default: state_reg <= ST_IDLE;
        endcase
      end

      // Placement is frozen before the halt takes over, so a request
      // withdrawn here has never been offered.
      if (halt) begin
        mnt_valid_reg <= 1'b0;
      end

      // Training writes RDOFS to 0 in the PHY, so the copies read 0 from the
      // fall of train_done. The clear comes after the sequencer because an
      // RDOFS write offered before the fall may still complete after it.
      if (!train_done) begin
        for (slot = 0; slot < 2 * LANES; slot = slot + 1) begin
          rdofs_reg[slot] <= 8'sd0;
        end
      end
    end
  end

  // ==========================================================================
  // Traffic hold
  // ==========================================================================
  // The scheduler is held off the rank from the MPR entry until the wait
  // after the exit has passed. A mode restore by the error unit takes the
  // rank out of MPR mode while PROBE keeps the offset of the stopped
  // measurement, and the bank unit's mode check no longer covers that time.
  // The hold never stops the error unit, whose commands bypass the scheduler.
  wire exit_wait = (state_reg == ST_WAIT)
                   && ((return_reg == ST_RELEASE) || (return_reg == ST_PREA));
  wire hold_on = busy_reg[rank_reg] && (mpr_on_reg || exit_wait);
  integer hold_rank;

  always @(posedge clk) begin
    if (!rst_n) begin
      drift_hold <= {RANKS{1'b0}};
    end else begin
      for (hold_rank = 0; hold_rank < RANKS; hold_rank = hold_rank + 1) begin
        drift_hold[hold_rank] <= hold_on && (rank_reg == hold_rank[0]);
      end
    end
  end

  // ==========================================================================
  // Register read
  // ==========================================================================
  wire       in_lane = (xreg_addr[11:8] == 4'h7) && (xreg_addr[7] != xreg_addr[6])
                       && (xreg_addr[5:2] < 4'd9) && (xreg_addr[1:0] == 2'b00)
                       && ((RANKS > 1) || !xreg_addr[7]);
  wire [4:0] read_slot = (xreg_addr[7] ? 5'd9 : 5'd0) + {1'b0, xreg_addr[5:2]};
  wire read_rank_now = (xreg_addr[7] == rank_reg);
  wire [3:0] read_lane = (xreg_addr[5:2] < 4'd9) ? xreg_addr[5:2] : 4'd0;

  always @(*) begin
    drift_reg_hit   = 1'b1;
    drift_reg_rdata = 32'd0;
    case (xreg_addr)
      OFS_CFG: drift_reg_rdata = cfg_reg;
      OFS_CFG1: drift_reg_rdata = cfg1_reg;
      OFS_STATUS: drift_reg_rdata = {8'd0, updates_reg, aborts_reg, {(8 - RANKS) {1'b0}}, busy_reg};
      default: begin
        if (in_lane) begin
          drift_reg_rdata = {
            15'd0,
            read_rank_now && median_valid[read_lane],
            {2{medians[read_lane][5]}},
            medians[read_lane],
            rdofs_reg[read_slot]
          };
        end else begin
          drift_reg_hit = 1'b0;
        end
      end
    endcase
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign m_mnt_valid = mnt_valid_reg;
  assign m_mnt_cmd   = mnt_cmd_reg;
  assign m_mnt_rank  = rank_reg;
  assign m_mnt_bg    = mnt_bg_reg;
  assign m_mnt_ba    = mnt_ba_reg;
  assign m_mnt_addr  = mnt_addr_reg;
  assign m_mnt_tag   = {`SCD_TAG_W{1'b0}};
  assign m_tap_valid = tap_valid_reg;
  assign m_tap_rank  = tap_rank_reg;
  assign m_tap_lane  = tap_lane_reg;
  assign m_tap_bit   = tap_bit_reg;
  assign m_tap_kind  = tap_kind_reg;
  assign m_tap_value = tap_value_reg;
  assign drift_busy  = busy_reg;

endmodule
