// ============================================================================
// scd_train_seq.v : training step sequencer
// ============================================================================
`include "scd_defs.vh"

module scd_train_seq #(
    parameter RANKS = 2
) (
    input wire                   clk,
    input wire                   rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // feature bits read in part
    input wire [`SCD_FEAT_W-1:0] cfg_feat,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                   init_done,
    input wire                   train_start,
    input wire [      RANKS-1:0] maint_abort,
    input wire [      RANKS-1:0] train_restart,
    input wire                   queues_empty,
    input wire                   drift_busy,
    input wire                   drift_tap_valid,
    input wire                   halt,

    // slot bus and maintenance reads
    input wire [           `SCD_PHASES-1:0] slot_valid,
    input wire [`SCD_PHASES*`SCD_CMD_W-1:0] slot_cmd,
    input wire [           `SCD_PHASES-1:0] slot_rank,
    input wire [`SCD_PHASES*`SCD_SRC_W-1:0] slot_src,
    input wire                              mrd_valid,
    input wire [            `SCD_SRC_W-1:0] mrd_src,

    // maintenance port
    output wire                        m_mnt_valid,
    output wire [      `SCD_CMD_W-1:0] m_mnt_cmd,
    output wire                        m_mnt_rank,
    output wire [       `SCD_BG_W-1:0] m_mnt_bg,
    output wire [       `SCD_BA_W-1:0] m_mnt_ba,
    output wire [`SCD_DRAM_ADDR_W-1:0] m_mnt_addr,
    output wire [      `SCD_TAG_W-1:0] m_mnt_tag,
    input  wire                        m_mnt_ready,

    // PHY tap and capture ports
    output wire       m_tap_valid,
    input  wire       m_tap_ready,
    output wire       m_tap_rank,
    output wire [3:0] m_tap_lane,
    output wire [3:0] m_tap_bit,
    output wire [2:0] m_tap_kind,
    output wire [7:0] m_tap_value,
    output wire       m_cap_req,
    output wire       m_cap_rank,
    output wire [2:0] m_cap_kind,
    input  wire       m_cap_valid,

    // register fields
    input  wire [ 1:0] rank_en,
    input  wire [ 3:0] step_en,
    input  wire [ 1:0] apply_req,
    output reg  [ 1:0] apply_taken,
    /* verilator lint_off UNUSEDSIGNAL */  // register words read by field
    input  wire [31:0] cfg0,
    input  wire [31:0] cfg1,
    input  wire [31:0] wait1,
    /* verilator lint_on UNUSEDSIGNAL */

    // command and next state of the request states
    output wire [                 4:0] state,
    output wire                        phase,
    output wire [                 5:0] vref_point,
    output wire                        vref_search,
    output wire                        pause,
    output wire                        slot_rd,
    output wire                        last_sample,
    output wire                        write_half,
    output wire                        cap_end,
    output wire                        collect_end,
    input  wire                        cmd_go,
    input  wire                        cmd_go_wait,
    input  wire [                 4:0] cmd_target,
    input  wire [                 8:0] cmd_wait,
    input  wire                        cmd_req,
    input  wire [      `SCD_CMD_W-1:0] cmd_cmd,
    input  wire [       `SCD_BG_W-1:0] cmd_bg,
    input  wire [       `SCD_BA_W-1:0] cmd_ba,
    input  wire [`SCD_DRAM_ADDR_W-1:0] cmd_addr,
    input  wire [                 2:0] step_kind,
    input  wire [                 1:0] step_field,

    // result write-back
    output wire       restart_take,
    output wire       halt_take,
    output wire       applying,
    output wire       sweep_more,
    input  wire       rd_rdq,
    input  wire [3:0] res_lane,
    input  wire [2:0] res_bit,
    input  wire [2:0] res_kind,
    input  wire       result_last,
    input  wire       res_sel_last,
    input  wire       mnt_pda,

    // result registers
    output wire       result_rank,
    output wire [1:0] result_step,
    output wire [1:0] lane_wr_field,
    input  wire [7:0] rd_value,
    output reg        fail_clear,
    output reg        fail_wr,

    // sweep control
    output reg                        sweep_clear,
    output wire                       sample_valid,
    output wire                       decide,
    output wire                       sweep_end,
    output wire                       sweep_last,
    output wire                       accept_clear,
    output wire [                7:0] point,
    output wire [                7:0] first_point,
    output wire [                7:0] last_point,
    output wire [                7:0] step_min,
    input  wire [  `SCD_DQ_BYTES-1:0] lane_pending,
    input  wire [`SCD_DQ_BYTES*3-1:0] lane_code,

    // status
    output wire             train_done,
    output wire             train_busy,
    output wire [RANKS-1:0] train_hold,
    output wire             int_train_fail
);

  // ==========================================================================
  // Codes and state
  // ==========================================================================
  `include "scd_train_defs.vh"

  reg  [4:0] state_reg;
  reg  [1:0] step_reg;
  reg        rank_reg;
  reg        busy_reg;
  reg        done_reg;

  // Configuration fields
  wire [3:0] samples = cfg0[3:0];
  wire [3:0] retries = cfg0[7:4];
  wire [7:0] min_width = cfg0[15:8];
  wire [7:0] tap_last = cfg0[23:16];
  wire [7:0] vref_lo = {2'b00, cfg1[5:0]};
  wire [7:0] vref_hi = {2'b00, cfg1[13:8]};
  wire [7:0] vref_min = cfg1[23:16];
  wire [7:0] cap_timeout = wait1[7:0];
  wire [7:0] rd_timeout = wait1[15:8];
  wire [7:0] settle = wait1[23:16];

  wire       two_ranks = (RANKS > 1) && cfg_feat[`SCD_FEAT_TWO_RANKS];

  // ==========================================================================
  // Step shape
  // ==========================================================================
  reg        phase_reg;  // VREF step: 0 write centering, 1 VREFDQ sweep
  wire       cap_step = (step_reg == STEP_WLVL) || (step_reg == STEP_GATE);
  wire       write_step = (step_reg == STEP_VREF);
  wire       vref_sweep = write_step && phase_reg;
  assign first_point = vref_sweep ? vref_lo : 8'd0;
  assign last_point  = vref_sweep ? vref_hi : tap_last;
  assign step_min    = vref_sweep ? vref_min : min_width;

  // ==========================================================================
  // Sweep control
  // ==========================================================================
  reg  [7:0] point_reg;
  wire       mrd_hit;
  wire       cap_take = (state_reg == ST_CAP) && m_cap_valid;
  wire       any_left = |lane_pending;
  reg        applying_reg;

  assign decide       = (state_reg == ST_DECIDE);
  assign sample_valid = cap_step ? cap_take : mrd_hit;
  assign sweep_end    = (state_reg == ST_SWEEP_END) && !halt_take;
  assign sweep_last   = sweep_end && !sweep_more;

  // ==========================================================================
  // Sequencer state
  // ==========================================================================
  reg [4:0] return_reg;
  reg [8:0] wait_reg;
  reg [3:0] attempt_reg;
  reg pause_reg;
  reg restart_reg;
  reg [1:0] clear_reg;
  reg start_reg;
  reg init_done_q;
  reg fail_int_reg;
  reg mode_on_reg;
  reg redo_reg;
  reg halting_reg;

  // VREFDQ search of write centering
  reg search_on_reg;
  reg [5:0] search_reg;

  // Maintenance request
  reg mnt_valid_reg;
  reg [`SCD_CMD_W-1:0] mnt_cmd_reg;
  reg [`SCD_BG_W-1:0] mnt_bg_reg;
  reg [`SCD_BA_W-1:0] mnt_ba_reg;
  reg [`SCD_DRAM_ADDR_W-1:0] mnt_addr_reg;
  wire mnt_fire = mnt_valid_reg && m_mnt_ready;

  // Tap write
  reg tap_valid_reg;
  reg tap_rank_reg;
  reg [3:0] tap_lane_reg;
  reg [3:0] tap_bit_reg;
  reg [2:0] tap_kind_reg;
  reg [7:0] tap_value_reg;
  wire tap_fire = tap_valid_reg && m_tap_ready;

  wire rank_present = !rank_reg || two_ranks;
  wire abort_now = maint_abort[rank_reg];
  wire restart_now = train_restart[rank_reg];
  // A restart can also arrive while a wait of the sweep runs.
  wire in_sweep = (state_reg >= ST_PREA) && (state_reg <= ST_EXIT2);
  wire wait_in_sweep = (state_reg == ST_WAIT) && (return_reg >= ST_PREA) && (return_reg <= ST_EXIT2);

  // After the sweep a restart runs the step again from its start, and in
  // the per-device VREFDQ writes it runs the writes again from PDA entry,
  // because the MR6 restore has set every device to the copy's value.
  wire pda_return = ((return_reg >= ST_PDA_ENTRY) && (return_reg <= ST_PDA_EXIT)) ||
      (return_reg == ST_ADVANCE);
  wire in_pda = ((state_reg >= ST_PDA_ENTRY) && (state_reg <= ST_PDA_EXIT)) ||
      (state_reg == ST_PDA_PRE) || ((state_reg == ST_WAIT) && pda_return);
  wire in_result = !applying_reg &&
      ((state_reg == ST_RESULT) || ((state_reg == ST_WAIT) && (return_reg == ST_RESULT)));
  wire sweep_state = in_sweep || wait_in_sweep || in_pda || in_result;

  // Lanes that write centering leaves without a window at the copy's VREFDQ
  // are swept again at VREF_LO, then every VREF_MIN + 1 codes up to VREF_HI,
  // so that every window the VREFDQ sweep could accept holds a search code.
  // The search stops once every lane has a window. A search code is swept
  // again only for a lane split into runs (RAGGED or ISLANDS), because a
  // lane with no window there would spend every retry at each code.
  reg split_left;
  integer code_lane;

  always @(*) begin
    split_left = 1'b0;
    for (code_lane = 0; code_lane < `SCD_DQ_BYTES; code_lane = code_lane + 1) begin
      if ((lane_code[code_lane*3+:3] == 3'd2) || (lane_code[code_lane*3+:3] == 3'd3)) begin
        split_left = 1'b1;
      end
    end
  end

  wire       searching = search_on_reg && !phase_reg;
  wire       retry_more = (attempt_reg < retries) && (searching ? split_left : any_left);
  wire [8:0] search_step = {3'd0, search_reg} + {1'b0, vref_min} + 9'd1;
  wire [5:0] search_next = search_on_reg ? search_step[5:0] : vref_lo[5:0];
  wire       search_left = search_on_reg ? (search_step <= {1'b0, vref_hi}) : (vref_lo <= vref_hi);
  wire       search_more = write_step && !phase_reg && any_left && search_left;
  assign sweep_more = retry_more || search_more;

  // MPR and write leveling modes take no PREA. A restart from the read
  // recovery finds the rank still in the mode of the step, so the exit MRS
  // goes first and the step starts again from PREA after its tMOD.
  wire       exit_first = mode_on_reg && !in_pda && !in_result;
  wire       redo_exit = redo_reg && (state_reg == ST_EXIT);
  wire [4:0] go_target = redo_exit ? ST_PREA : cmd_target;

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  task mnt_load;
    input [`SCD_CMD_W-1:0] cmd;
    input [`SCD_BG_W-1:0] bg;
    input [`SCD_BA_W-1:0] ba;
    input [`SCD_DRAM_ADDR_W-1:0] addr;
    begin
      if (!mnt_valid_reg) begin
        mnt_valid_reg <= 1'b1;
        mnt_cmd_reg   <= cmd;
        mnt_bg_reg    <= bg;
        mnt_ba_reg    <= ba;
        mnt_addr_reg  <= addr;
      end
    end
  endtask

  `include "scd_train_tasks.vh"

  task halt_end;
    begin
      halting_reg <= 1'b0;
      busy_reg    <= 1'b0;
      done_reg    <= 1'b0;
      step_reg    <= STEP_WLVL;
      rank_reg    <= 1'b0;
      phase_reg   <= 1'b0;
      state_reg   <= ST_HALTED;
    end
  endtask

  task step_advance;
    begin
      if (step_reg != STEP_VREF) begin
        step_reg  <= step_reg + 2'd1;
        state_reg <= ST_NEXT;
      end else if (rank_reg || !two_ranks) begin
        step_reg  <= STEP_WLVL;
        rank_reg  <= 1'b0;
        busy_reg  <= 1'b0;
        done_reg  <= 1'b1;
        state_reg <= ST_IDLE;
      end else begin
        step_reg  <= STEP_WLVL;
        rank_reg  <= 1'b1;
        state_reg <= ST_NEXT;
      end
    end
  endtask

  assign restart_take = restart_reg && !tap_valid_reg && sweep_state && !halt && !halting_reg;

  // Halt of an open step
  // The step ends once a tap write under way has completed. Its taps are
  // then written back from the result registers, and its commands are never
  // placed, because the restart resets the devices.
  wire   step_open = !applying_reg && !halting_reg && (state_reg != ST_IDLE)
      && (state_reg != ST_HALTED);
  assign halt_take = halt && step_open && !tap_valid_reg;
  wire write_back = (state_reg != ST_CLEAR) && (state_reg != ST_NEXT) && (state_reg != ST_ADVANCE);
  assign accept_clear = (state_reg == ST_NEXT)
      || ((state_reg == ST_RESULT) && tap_fire && result_last && !applying_reg && write_step);

  always @(*) begin
    sweep_clear = (state_reg == ST_NEXT) || restart_take
        || ((state_reg == ST_SWEEP_END) && !applying_reg)
        || ((state_reg == ST_RESULT) && tap_fire && result_last && !applying_reg);
    apply_taken = 2'b00;
    fail_clear = (state_reg == ST_SWEEP_END) && !sweep_more && !phase_reg && !halt_take;
    fail_wr = (state_reg == ST_SWEEP_END) && any_left && !sweep_more && !halt_take;
    if ((state_reg == ST_IDLE) && !start_reg && done_reg) begin
      apply_taken = apply_req[0] ? 2'b01 : apply_req[1] ? 2'b10 : 2'b00;
    end
  end


  // ==========================================================================
  // Samples
  // ==========================================================================
  wire cap_req;

  scd_train_sample u_sample (
      .clk         (clk),
      .rst_n       (rst_n),
      .state       (state_reg),
      .step        (step_reg),
      .rank        (rank_reg),
      .restart_take(restart_take || halt_take),
      .mnt_fire    (mnt_fire),
      .mnt_cmd     (mnt_cmd_reg),
      .m_cap_valid (m_cap_valid),
      .samples     (samples),
      .cap_timeout (cap_timeout),
      .rd_timeout  (rd_timeout),
      .slot_valid  (slot_valid),
      .slot_cmd    (slot_cmd),
      .slot_rank   (slot_rank),
      .slot_src    (slot_src),
      .mrd_valid   (mrd_valid),
      .mrd_src     (mrd_src),
      .mrd_hit     (mrd_hit),
      .slot_rd     (slot_rd),
      .last_sample (last_sample),
      .write_half  (write_half),
      .cap_end     (cap_end),
      .collect_end (collect_end),
      .cap_req     (cap_req)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= ST_IDLE;
      return_reg    <= ST_IDLE;
      step_reg      <= STEP_WLVL;
      rank_reg      <= 1'b0;
      phase_reg     <= 1'b0;
      busy_reg      <= 1'b0;
      done_reg      <= 1'b0;
      wait_reg      <= 9'd0;
      attempt_reg   <= 4'd0;
      pause_reg     <= 1'b0;
      restart_reg   <= 1'b0;
      applying_reg  <= 1'b0;
      clear_reg     <= 2'd0;
      start_reg     <= 1'b0;
      init_done_q   <= 1'b0;
      fail_int_reg  <= 1'b0;
      mode_on_reg   <= 1'b0;
      redo_reg      <= 1'b0;
      halting_reg   <= 1'b0;
      search_on_reg <= 1'b0;
      search_reg    <= 6'd0;
      point_reg     <= 8'd0;
      mnt_valid_reg <= 1'b0;
      mnt_cmd_reg   <= `SCD_CMD_NOP;
      mnt_bg_reg    <= {`SCD_BG_W{1'b0}};
      mnt_ba_reg    <= {`SCD_BA_W{1'b0}};
      mnt_addr_reg  <= {`SCD_DRAM_ADDR_W{1'b0}};
      tap_valid_reg <= 1'b0;
      tap_rank_reg  <= 1'b0;
      tap_lane_reg  <= 4'd0;
      tap_bit_reg   <= 4'd0;
      tap_kind_reg  <= 3'd0;
      tap_value_reg <= 8'd0;
    end else begin
      init_done_q  <= init_done;
      fail_int_reg <= fail_wr;

      if (mnt_fire) begin
        mnt_valid_reg <= 1'b0;
      end
      if (tap_fire) begin
        tap_valid_reg <= 1'b0;
      end

      // Mode of the step in force
      if (mnt_fire && (state_reg == ST_ENTRY) && !write_step) begin
        mode_on_reg <= 1'b1;
      end else if (mnt_fire && (state_reg == ST_EXIT)) begin
        mode_on_reg <= 1'b0;
      end

      // Training starts when initialization completes and on request. A
      // start asked for during a run or an apply is held until it ends, and
      // train_done stays low meanwhile. A halted channel drops a pending
      // start, and the restart brings a new one.
      if ((init_done && !init_done_q) || (train_start && init_done)) begin
        start_reg <= 1'b1;
      end
      if (halt) begin
        start_reg <= 1'b0;
      end
      if (!init_done) begin
        done_reg <= 1'b0;
      end

      // A restart waits for an open tap write to finish
      if (busy_reg && restart_now && sweep_state && !halt) begin
        restart_reg <= 1'b1;
      end

      if (halt_take) begin
        restart_reg   <= 1'b0;
        pause_reg     <= 1'b0;
        redo_reg      <= 1'b0;
        mode_on_reg   <= 1'b0;
        attempt_reg   <= 4'd0;
        clear_reg     <= 2'd0;
        wait_reg      <= 9'd0;
        return_reg    <= ST_IDLE;
        mnt_valid_reg <= 1'b0;
        if (write_back) begin
          halting_reg <= 1'b1;
          state_reg   <= ST_RESULT;
        end else begin
          halt_end;
        end
      end else if (restart_take) begin
        restart_reg   <= 1'b0;
        pause_reg     <= 1'b0;
        mnt_valid_reg <= 1'b0;
        point_reg     <= first_point;
        if (in_pda) begin
          state_reg <= ST_PDA_PRE;
        end else if (in_result) begin
          state_reg <= ST_NEXT;
        end else if (exit_first) begin
          redo_reg  <= 1'b1;
          state_reg <= ST_EXIT;
        end else begin
          state_reg <= ST_PREA;
        end
      end else begin
        case (state_reg)
          ST_IDLE: begin
            if (start_reg && init_done) begin
              start_reg <= 1'b0;
              rank_reg  <= 1'b0;
              step_reg  <= STEP_WLVL;
              done_reg  <= 1'b0;
              clear_reg <= 2'd0;
              state_reg <= ST_CLEAR;
            end else if (apply_taken != 2'b00) begin
              applying_reg <= 1'b1;
              busy_reg     <= 1'b1;
              rank_reg     <= apply_taken[1];
              state_reg    <= ST_RESULT;
            end
          end

          // Training takes over once the lines already queued have drained,
          // drift has released its rank and a drift tap write under way has
          // ended. A measurement stopped here writes PROBE back to 0 and
          // leaves MPR mode first, and the reads held behind it drain after
          // the release. Then RDOFS and PROBE of every lane of each present
          // rank to 0. A start with no rank or no step enabled still clears
          // them, because drift holds its RDOFS copies at 0 from the fall of
          // train_done.
          ST_CLEAR: begin
            if (!busy_reg) begin
              busy_reg <= queues_empty && !drift_busy && !drift_tap_valid;
            end else if (tap_fire) begin
              clear_reg <= clear_reg + 2'd1;
              if ((clear_reg == 2'd3) || ((clear_reg == 2'd1) && !two_ranks)) begin
                rank_reg  <= 1'b0;
                state_reg <= ST_NEXT;
              end
            end else if (!tap_valid_reg) begin
              tap_valid_reg <= 1'b1;
              tap_rank_reg  <= clear_reg[1];
              tap_lane_reg  <= EVERY;
              tap_bit_reg   <= EVERY;
              tap_kind_reg  <= clear_reg[0] ? KIND_PROBE : KIND_RDOFS;
              tap_value_reg <= 8'd0;
            end
          end

          ST_NEXT: begin
            attempt_reg   <= 4'd0;
            phase_reg     <= 1'b0;
            search_on_reg <= 1'b0;
            pause_reg     <= 1'b0;
            point_reg     <= 8'd0;
            if (rank_present && rank_en[rank_reg] && step_en[step_reg]) begin
              state_reg <= ST_PREA;
            end else begin
              step_advance;
            end
          end

          // Tap boundary: pause for refresh, or move to the next point
          ST_TAP: begin
            if (abort_now) begin
              pause_reg <= 1'b1;
              state_reg <= ST_EXIT_PRE;
            end else if (vref_sweep) begin
              state_reg <= ST_VPRE;
            end else if (tap_fire) begin
              wait_then({1'b0, settle}, ST_ISSUE);
            end else begin
              tap_load(EVERY, EVERY, step_kind, point_reg);
            end
          end

          ST_DECIDE: begin
            if (point_reg == last_point) begin
              state_reg <= ST_SWEEP_END;
            end else begin
              point_reg <= point_reg + 8'd1;
              state_reg <= ST_TAP;
            end
          end

          ST_SWEEP_END: begin
            point_reg <= first_point;
            if (retry_more) begin
              attempt_reg <= attempt_reg + 4'd1;
              state_reg   <= ST_TAP;
            end else if (search_more) begin
              attempt_reg   <= 4'd0;
              search_on_reg <= 1'b1;
              search_reg    <= search_next;
              state_reg     <= ST_VPRE;
            end else if (write_step && !phase_reg) begin
              state_reg <= ST_RESULT;
            end else begin
              state_reg <= ST_EXIT_PRE;
            end
          end

          ST_PAUSE: begin
            if (!abort_now) begin
              pause_reg <= 1'b0;
              state_reg <= ST_PREA;
            end
          end

          // Every result of the kind, failed lanes with their held value
          ST_RESULT: begin
            if (tap_fire) begin
              if (result_last) begin
                if (halting_reg) begin
                  halt_end;
                end else if (applying_reg) begin
                  if (res_sel_last) begin
                    applying_reg <= 1'b0;
                    busy_reg     <= 1'b0;
                    state_reg    <= ST_IDLE;
                  end
                end else if (write_step) begin
                  phase_reg   <= 1'b1;
                  attempt_reg <= 4'd0;
                  point_reg   <= vref_lo;
                  state_reg   <= ST_TAP;
                end else begin
                  step_advance;
                end
              end
            end else begin
              tap_load(res_lane, rd_rdq ? {1'b0, res_bit} : 4'd0, res_kind, rd_value);
            end
          end

          ST_ADVANCE: step_advance;

          ST_HALTED: begin
            if (!halt) begin
              state_reg <= ST_IDLE;
            end
          end

          ST_PREA, ST_ENTRY, ST_ACT, ST_VPRE, ST_VMRS, ST_VACT, ST_ISSUE, ST_SLOT, ST_CAP,
          ST_COLLECT, ST_EXIT_PRE, ST_EXIT, ST_EXIT2, ST_PDA_PRE, ST_PDA_ENTRY, ST_PDA_SET,
          ST_PDA_CLR, ST_PDA_EXIT: begin
            if (cmd_go && redo_exit) begin
              redo_reg <= 1'b0;
            end
            if (cmd_go && cmd_go_wait) begin
              wait_then(cmd_wait, go_target);
            end else if (cmd_go) begin
              state_reg <= go_target;
            end else if (cmd_req) begin
              mnt_load(cmd_cmd, cmd_bg, cmd_ba, cmd_addr);
            end
          end

          ST_WAIT: begin
            if (wait_reg <= 9'd1) begin
              state_reg <= return_reg;
            end else begin
              wait_reg <= wait_reg - 9'd1;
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
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign m_mnt_valid    = mnt_valid_reg;
  assign m_mnt_cmd      = mnt_cmd_reg;
  assign m_mnt_rank     = rank_reg;
  assign m_mnt_bg       = mnt_bg_reg;
  assign m_mnt_ba       = mnt_ba_reg;
  assign m_mnt_addr     = mnt_addr_reg;
  assign m_mnt_tag      = {{(`SCD_TAG_W - 1) {1'b0}}, mnt_pda} << `SCD_TAG_PDA;
  assign m_tap_valid    = tap_valid_reg;
  assign m_tap_rank     = tap_rank_reg;
  assign m_tap_lane     = tap_lane_reg;
  assign m_tap_bit      = tap_bit_reg;
  assign m_tap_kind     = tap_kind_reg;
  assign m_tap_value    = tap_value_reg;
  assign m_cap_req      = cap_req;
  assign m_cap_rank     = rank_reg;
  assign m_cap_kind     = (step_reg == STEP_GATE) ? CAP_GATE : CAP_WLVL;
  assign result_rank    = rank_reg;
  assign result_step    = step_reg;
  assign lane_wr_field  = step_field;
  assign point          = point_reg;
  assign train_busy     = busy_reg;
  assign train_done     = done_reg && init_done && !start_reg;
  assign int_train_fail = fail_int_reg;
  assign state          = state_reg;
  assign phase          = phase_reg;
  assign vref_point     = phase_reg ? point_reg[5:0] : search_reg;
  assign vref_search    = searching;
  assign pause          = pause_reg;
  assign applying       = applying_reg;

  // Rank held by a step
  // The hold drops while a step waits out a refresh or self-refresh request,
  // so the refresh unit can take the rank. An apply writes taps only.
  wire hold_any = busy_reg && !applying_reg && (state_reg != ST_PAUSE);

  genvar hold_rank;
  generate
    for (hold_rank = 0; hold_rank < RANKS; hold_rank = hold_rank + 1) begin : g_hold
      assign train_hold[hold_rank] = hold_any && (rank_reg == hold_rank[0]);
    end
  endgenerate

endmodule
