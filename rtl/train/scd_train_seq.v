// ============================================================================
// scd_train_seq.v : training step sequencer
// ============================================================================
`include "scd_defs.vh"

module scd_train_seq #(
    parameter RANKS = 2
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // buses read in part
    input  wire [`SCD_CFG_TIM_W-1:0]            cfg_tim,
    input  wire [`SCD_CFG_MR_W-1:0]             cfg_mr,
    input  wire [`SCD_FEAT_W-1:0]               cfg_feat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                 init_done,
    input  wire                                 train_start,
    input  wire [RANKS-1:0]                     maint_abort,
    input  wire [RANKS-1:0]                     train_restart,

    // slot bus and maintenance reads
    input  wire [`SCD_PHASES-1:0]               slot_valid,
    input  wire [`SCD_PHASES*`SCD_CMD_W-1:0]    slot_cmd,
    input  wire [`SCD_PHASES-1:0]               slot_rank,
    input  wire [`SCD_PHASES*`SCD_SRC_W-1:0]    slot_src,
    input  wire                                 mrd_valid,
    input  wire [`SCD_SRC_W-1:0]                mrd_src,

    // maintenance port
    output wire                                 m_mnt_valid,
    output wire [`SCD_CMD_W-1:0]                m_mnt_cmd,
    output wire                                 m_mnt_rank,
    output wire [`SCD_BG_W-1:0]                 m_mnt_bg,
    output wire [`SCD_BA_W-1:0]                 m_mnt_ba,
    output wire [`SCD_DRAM_ADDR_W-1:0]          m_mnt_addr,
    output wire [`SCD_TAG_W-1:0]                m_mnt_tag,
    input  wire                                 m_mnt_ready,
    output wire [`SCD_DQ_BYTES-1:0]             trn_pda_mask,

    // PHY tap and capture ports
    output wire                                 m_tap_valid,
    input  wire                                 m_tap_ready,
    output wire                                 m_tap_rank,
    output wire [3:0]                           m_tap_lane,
    output wire [3:0]                           m_tap_bit,
    output wire [2:0]                           m_tap_kind,
    output wire [7:0]                           m_tap_value,
    output wire                                 m_cap_req,
    output wire                                 m_cap_rank,
    output wire [2:0]                           m_cap_kind,
    input  wire                                 m_cap_valid,

    // register fields
    input  wire [1:0]                           rank_en,
    input  wire [3:0]                           step_en,
    input  wire [1:0]                           apply_req,
    output reg  [1:0]                           apply_taken,
    /* verilator lint_off UNUSEDSIGNAL */  // register words read by field
    input  wire [31:0]                          cfg0,
    input  wire [31:0]                          cfg1,
    input  wire [31:0]                          cfg2,
    input  wire [31:0]                          wait0,
    input  wire [31:0]                          wait1,
    /* verilator lint_on UNUSEDSIGNAL */

    // result registers
    output wire                                 result_rank,
    output wire [1:0]                           result_step,
    output wire [1:0]                           lane_wr_field,
    output reg  [1:0]                           rd_field,
    output reg                                  rd_rdq,
    output reg  [6:0]                           rd_index,
    input  wire [7:0]                           rd_value,
    output reg                                  fail_clear,
    output reg                                  fail_wr,

    // sweep control
    output reg                                  sweep_clear,
    output wire                                 sample_valid,
    output wire                                 decide,
    output wire                                 sweep_end,
    output wire                                 accept_clear,
    output wire [7:0]                           point,
    output wire [7:0]                           first_point,
    output wire [7:0]                           last_point,
    output wire [7:0]                           step_min,
    input  wire [`SCD_DQ_BYTES-1:0]             lane_newly,
    input  wire [`SCD_DQ_BYTES-1:0]             lane_pending,

    // status
    output wire                                 train_done,
    output wire                                 train_busy,
    output wire [RANKS-1:0]                     train_hold,
    output wire                                 int_train_fail
);

  // ==========================================================================
  // Sizes and codes
  // ==========================================================================
  localparam OPCODE_W = `SCD_MR_OPCODE_W;

  localparam [1:0] STEP_WLVL = 2'd0;
  localparam [1:0] STEP_GATE = 2'd1;
  localparam [1:0] STEP_DESKEW = 2'd2;
  localparam [1:0] STEP_VREF = 2'd3;

  localparam [2:0] KIND_WLVL = 3'd0;
  localparam [2:0] KIND_GATE = 3'd1;
  localparam [2:0] KIND_RDQ = 3'd2;
  localparam [2:0] KIND_WDQ = 3'd3;
  localparam [2:0] KIND_RDOFS = 3'd4;
  localparam [2:0] KIND_PROBE = 3'd5;

  localparam [2:0] CAP_WLVL = 3'd0;
  localparam [2:0] CAP_GATE = 3'd1;

  localparam [3:0] EVERY = 4'hF;

  // Result register fields
  localparam [1:0] FIELD_WLVL = 2'd0;
  localparam [1:0] FIELD_GATE = 2'd1;
  localparam [1:0] FIELD_WDQ = 2'd2;
  localparam [1:0] FIELD_VREF = 2'd3;


  localparam STATE_W = 5;

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_CLEAR = 5'd1;
  localparam [4:0] ST_NEXT = 5'd2;
  localparam [4:0] ST_PREA = 5'd3;
  localparam [4:0] ST_ENTRY = 5'd4;
  localparam [4:0] ST_ACT = 5'd5;
  localparam [4:0] ST_TAP = 5'd6;
  localparam [4:0] ST_VPRE = 5'd7;
  localparam [4:0] ST_VMRS = 5'd8;
  localparam [4:0] ST_VACT = 5'd9;
  localparam [4:0] ST_ISSUE = 5'd10;
  localparam [4:0] ST_SLOT = 5'd11;
  localparam [4:0] ST_CAP = 5'd12;
  localparam [4:0] ST_COLLECT = 5'd13;
  localparam [4:0] ST_DECIDE = 5'd14;
  localparam [4:0] ST_SWEEP_END = 5'd15;
  localparam [4:0] ST_EXIT_PRE = 5'd16;
  localparam [4:0] ST_EXIT = 5'd17;
  localparam [4:0] ST_EXIT2 = 5'd18;
  localparam [4:0] ST_PAUSE = 5'd19;
  localparam [4:0] ST_RESULT = 5'd20;
  localparam [4:0] ST_PDA_ENTRY = 5'd21;
  localparam [4:0] ST_PDA_SET = 5'd22;
  localparam [4:0] ST_PDA_CLR = 5'd23;
  localparam [4:0] ST_PDA_EXIT = 5'd24;
  localparam [4:0] ST_WAIT = 5'd25;
  localparam [4:0] ST_ADVANCE = 5'd26;

  reg  [ 4:0] state_reg;
  reg  [ 1:0] step_reg;
  reg         rank_reg;
  reg         busy_reg;
  reg         done_reg;

  // Configuration fields
  wire [3:0] samples = cfg0[3:0];
  wire [3:0] retries = cfg0[7:4];
  wire [7:0] min_width = cfg0[15:8];
  wire [7:0] tap_last = cfg0[23:16];
  wire [7:0] vref_lo = {2'b00, cfg1[5:0]};
  wire [7:0] vref_hi = {2'b00, cfg1[13:8]};
  wire [7:0] vref_min = cfg1[23:16];
  wire [`SCD_ROW_W-1:0] train_row = cfg2[17:0];
  wire [`SCD_BG_W-1:0] train_bg = cfg2[21:20];
  wire [`SCD_BA_W-1:0] train_ba = cfg2[25:24];
  wire [7:0] wait_wlmrd = wait0[7:0];
  wire [7:0] wait_vrefdqe = wait0[15:8];
  wire [7:0] wait_vrefdqx = wait0[23:16];
  wire [7:0] cap_timeout = wait1[7:0];
  wire [7:0] rd_timeout = wait1[15:8];
  wire [7:0] settle = wait1[23:16];

  wire two_ranks = (RANKS > 1) && cfg_feat[`SCD_FEAT_TWO_RANKS];

  function automatic [OPCODE_W-1:0] mr6_with;
    input [OPCODE_W-1:8] upper;
    input range;
    input train;
    input [5:0] value;
    begin
      mr6_with = {upper, train, range, value};
    end
  endfunction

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

  // Opcodes, waits and tap kind of the step
  wire [         2:0] mode_mr;
  wire [OPCODE_W-1:0] entry_opcode;
  wire [OPCODE_W-1:0] exit_opcode;
  wire [         8:0] entry_wait;
  wire [         8:0] wait_mod;
  wire [OPCODE_W-1:0] mr3_normal;
  wire [OPCODE_W-1:0] mr3_pda;
  wire [OPCODE_W-1:8] mr6_upper;
  wire                mr6_range;
  wire [         5:0] mr6_value;
  wire [         2:0] step_kind;
  wire [         1:0] step_field;

  scd_train_mode u_mode (
      .cfg_tim     (cfg_tim),
      .cfg_mr      (cfg_mr),
      .rank        (rank_reg),
      .step        (step_reg),
      .phase       (phase_reg),
      .wait_wlmrd  (wait_wlmrd),
      .wait_vrefdqe(wait_vrefdqe),
      .mode_mr     (mode_mr),
      .entry_opcode(entry_opcode),
      .exit_opcode (exit_opcode),
      .entry_wait  (entry_wait),
      .wait_mod    (wait_mod),
      .mr3_normal  (mr3_normal),
      .mr3_pda     (mr3_pda),
      .mr6_upper   (mr6_upper),
      .mr6_range   (mr6_range),
      .mr6_value   (mr6_value),
      .step_kind   (step_kind),
      .step_field  (step_field)
  );

  // ==========================================================================
  // Sweep control
  // ==========================================================================
  reg  [7:0] point_reg;
  wire       mrd_hit = mrd_valid && (mrd_src == `SCD_SRC_TRAIN);
  wire       cap_take = (state_reg == ST_CAP) && m_cap_valid;
  wire       any_left = |lane_pending;
  reg        applying_reg;

  assign decide       = (state_reg == ST_DECIDE);
  assign sample_valid = cap_step ? cap_take : mrd_hit;
  assign sweep_end    = (state_reg == ST_SWEEP_END);

  // ==========================================================================
  // Sequencer state
  // ==========================================================================
  reg  [4:0] return_reg;
  reg  [8:0] wait_reg;
  reg  [3:0] attempt_reg;
  reg  [3:0] issued_reg;
  reg        write_half_reg;
  reg  [7:0] timer_reg;
  reg  [4:0] read_out_reg;
  reg        pause_reg;
  reg        restart_reg;
  reg  [3:0] device_reg;
  reg  [8:0] vref_ok_reg;
  reg  [6:0] index_reg;
  reg  [3:0] res_lane_reg;
  reg  [2:0] res_bit_reg;
  reg  [1:0] res_sel_reg;
  reg  [1:0] clear_reg;
  reg        start_reg;
  reg        init_done_q;
  reg        fail_int_reg;

  // Maintenance request
  reg                        mnt_valid_reg;
  reg [      `SCD_CMD_W-1:0] mnt_cmd_reg;
  reg [       `SCD_BG_W-1:0] mnt_bg_reg;
  reg [       `SCD_BA_W-1:0] mnt_ba_reg;
  reg [`SCD_DRAM_ADDR_W-1:0] mnt_addr_reg;
  reg                        mnt_pda_reg;
  reg [   `SCD_DQ_BYTES-1:0] pda_mask_reg;
  wire                       mnt_fire = mnt_valid_reg && m_mnt_ready;

  // Tap write
  reg                        tap_valid_reg;
  reg                        tap_rank_reg;
  reg [                 3:0] tap_lane_reg;
  reg [                 3:0] tap_bit_reg;
  reg [                 2:0] tap_kind_reg;
  reg [                 7:0] tap_value_reg;
  wire                       tap_fire = tap_valid_reg && m_tap_ready;

  reg                        cap_req_reg;

  // Slot bus watch for the gate capture
  reg                        slot_rd;
  integer                    p;

  always @(*) begin
    slot_rd = 1'b0;
    for (p = 0; p < `SCD_PHASES; p = p + 1) begin
      if (slot_valid[p] && (slot_src[p*`SCD_SRC_W+:`SCD_SRC_W] == `SCD_SRC_TRAIN)
          && (slot_cmd[p*`SCD_CMD_W+:`SCD_CMD_W] == `SCD_CMD_RD) && (slot_rank[p] == rank_reg)) begin
        slot_rd = 1'b1;
      end
    end
  end

  wire rank_present = !rank_reg || two_ranks;
  wire restart_take;
  wire abort_now = maint_abort[rank_reg];
  wire restart_now = train_restart[rank_reg];
  wire sweep_state = (state_reg >= ST_PREA) && (state_reg <= ST_EXIT2);
  wire last_sample = ({1'b0, issued_reg} + 5'd1 >= {1'b0, samples});
  wire result_last = rd_rdq ? (index_reg == 7'd71) : (index_reg == 7'd8);
  wire read_fire = mnt_fire && (mnt_cmd_reg == `SCD_CMD_RD);
  wire mrd_ours = mrd_hit && (read_out_reg != 5'd0);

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

  task mrs_load;
    input [2:0] index;
    input [OPCODE_W-1:0] opcode;
    begin
      mnt_load(`SCD_CMD_MRS, {1'b0, index[2]}, index[1:0], opcode);
    end
  endtask

  `include "scd_train_tasks.vh"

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

  task sweep_begin;
    begin
      point_reg      <= first_point;
      issued_reg     <= 4'd0;
      write_half_reg <= 1'b0;
    end
  endtask

  assign restart_take = restart_reg && !tap_valid_reg && sweep_state;
  assign accept_clear = (state_reg == ST_NEXT)
      || ((state_reg == ST_RESULT) && tap_fire && result_last && !applying_reg && write_step);
  wire   no_work = ((rank_en & {two_ranks, 1'b1}) == 2'b00) || (step_en == 4'd0);

  always @(*) begin
    sweep_clear = (state_reg == ST_NEXT) || restart_take
        || ((state_reg == ST_SWEEP_END) && !applying_reg)
        || ((state_reg == ST_RESULT) && tap_fire && result_last && !applying_reg);
    apply_taken = 2'b00;
    fail_clear  = (state_reg == ST_NEXT) && rank_present && rank_en[rank_reg] && step_en[step_reg];
    fail_wr     = (state_reg == ST_SWEEP_END) && any_left && (attempt_reg >= retries);
    if ((state_reg == ST_IDLE) && !start_reg && done_reg) begin
      apply_taken = apply_req[0] ? 2'b01 : apply_req[1] ? 2'b10 : 2'b00;
    end
  end

  wire pda_state = (state_reg >= ST_PDA_ENTRY) && (state_reg <= ST_PDA_EXIT);

  always @(*) begin
    rd_rdq   = (res_sel_reg == 2'd2) && !pda_state;
    rd_index = rd_rdq ? index_reg : pda_state ? {3'd0, device_reg} : {3'd0, res_lane_reg};
    case (res_sel_reg)
      2'd0:    rd_field = FIELD_WLVL;
      2'd1:    rd_field = FIELD_GATE;
      default: rd_field = FIELD_WDQ;
    endcase
    if (pda_state) begin
      rd_field = FIELD_VREF;
    end
  end

  wire [5:0] vref_value = rd_value[5:0];

  reg [2:0] res_kind;
  always @(*) begin
    case (res_sel_reg)
      2'd0:    res_kind = KIND_WLVL;
      2'd1:    res_kind = KIND_GATE;
      2'd2:    res_kind = KIND_RDQ;
      default: res_kind = KIND_WDQ;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      return_reg     <= ST_IDLE;
      step_reg       <= STEP_WLVL;
      rank_reg       <= 1'b0;
      phase_reg      <= 1'b0;
      busy_reg       <= 1'b0;
      done_reg       <= 1'b0;
      wait_reg       <= 9'd0;
      attempt_reg    <= 4'd0;
      issued_reg     <= 4'd0;
      write_half_reg <= 1'b0;
      timer_reg      <= 8'd0;
      read_out_reg   <= 5'd0;
      pause_reg      <= 1'b0;
      restart_reg    <= 1'b0;
      device_reg     <= 4'd0;
      vref_ok_reg    <= 9'd0;
      index_reg      <= 7'd0;
      res_lane_reg   <= 4'd0;
      res_bit_reg    <= 3'd0;
      res_sel_reg    <= 2'd0;
      applying_reg   <= 1'b0;
      clear_reg      <= 2'd0;
      start_reg      <= 1'b0;
      init_done_q    <= 1'b0;
      fail_int_reg   <= 1'b0;
      point_reg      <= 8'd0;
      mnt_valid_reg  <= 1'b0;
      mnt_cmd_reg    <= `SCD_CMD_NOP;
      mnt_bg_reg     <= {`SCD_BG_W{1'b0}};
      mnt_ba_reg     <= {`SCD_BA_W{1'b0}};
      mnt_addr_reg   <= {`SCD_DRAM_ADDR_W{1'b0}};
      mnt_pda_reg    <= 1'b0;
      pda_mask_reg   <= {`SCD_DQ_BYTES{1'b0}};
      tap_valid_reg  <= 1'b0;
      tap_rank_reg   <= 1'b0;
      tap_lane_reg   <= 4'd0;
      tap_bit_reg    <= 4'd0;
      tap_kind_reg   <= 3'd0;
      tap_value_reg  <= 8'd0;
      cap_req_reg    <= 1'b0;
    end else begin
      init_done_q  <= init_done;
      cap_req_reg  <= 1'b0;
      fail_int_reg <= fail_wr;

      if (mnt_fire) begin
        mnt_valid_reg <= 1'b0;
      end
      if (tap_fire) begin
        tap_valid_reg <= 1'b0;
      end

      // Training starts when initialization completes and on request
      if ((init_done && !init_done_q) || (train_start && init_done)) begin
        start_reg <= 1'b1;
      end
      if (!init_done) begin
        done_reg <= 1'b0;
      end

      // Outstanding maintenance reads
      if (read_fire && !mrd_ours) begin
        read_out_reg <= read_out_reg + 5'd1;
      end else if (!read_fire && mrd_ours) begin
        read_out_reg <= read_out_reg - 5'd1;
      end

      // A restart waits for an open tap write to finish
      if (busy_reg && restart_now && sweep_state) begin
        restart_reg <= 1'b1;
      end

      if (restart_take) begin
        restart_reg   <= 1'b0;
        pause_reg     <= 1'b0;
        mnt_valid_reg <= 1'b0;
        read_out_reg  <= 5'd0;
        state_reg     <= ST_PREA;
        sweep_begin;
      end else begin
        case (state_reg)
          ST_IDLE: begin
            if (start_reg && init_done) begin
              start_reg <= 1'b0;
              rank_reg  <= 1'b0;
              step_reg  <= STEP_WLVL;
              if (no_work) begin
                done_reg <= 1'b1;
              end else begin
                busy_reg  <= 1'b1;
                done_reg  <= 1'b0;
                clear_reg <= 2'd0;
                state_reg <= ST_CLEAR;
              end
            end else if (apply_taken != 2'b00) begin
              applying_reg <= 1'b1;
              busy_reg     <= 1'b1;
              rank_reg     <= apply_taken[1];
              res_sel_reg  <= 2'd0;
              index_reg    <= 7'd0;
              res_lane_reg <= 4'd0;
              res_bit_reg  <= 3'd0;
              state_reg    <= ST_RESULT;
            end
          end

          // RDOFS and PROBE of every lane of each present rank to 0
          ST_CLEAR: begin
            if (tap_fire) begin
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
            attempt_reg  <= 4'd0;
            phase_reg    <= 1'b0;
            pause_reg    <= 1'b0;
            point_reg    <= 8'd0;
            issued_reg   <= 4'd0;
            if (rank_present && rank_en[rank_reg] && step_en[step_reg]) begin
              state_reg <= ST_PREA;
            end else begin
              step_advance;
            end
          end

          ST_PREA: begin
            if (mnt_fire) begin
              state_reg <= ST_ENTRY;
            end else begin
              mnt_load(`SCD_CMD_PREA, 2'd0, 2'd0, 18'd1 << 10);
            end
          end

          ST_ENTRY: begin
            if (mnt_fire) begin
              wait_then(entry_wait, (write_step && !phase_reg) ? ST_ACT : ST_TAP);
            end else begin
              mrs_load(mode_mr, entry_opcode);
            end
          end

          ST_ACT: begin
            if (mnt_fire) begin
              state_reg <= ST_TAP;
            end else begin
              mnt_load(`SCD_CMD_ACT, train_bg, train_ba, train_row);
            end
          end

          // Tap boundary: pause for refresh, or move to the next point
          ST_TAP: begin
            issued_reg     <= 4'd0;
            write_half_reg <= 1'b0;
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

          ST_VPRE: begin
            if (mnt_fire) begin
              state_reg <= ST_VMRS;
            end else begin
              mnt_load(`SCD_CMD_PREA, 2'd0, 2'd0, 18'd1 << 10);
            end
          end

          ST_VMRS: begin
            if (mnt_fire) begin
              wait_then({1'b0, wait_vrefdqe}, ST_VACT);
            end else begin
              mrs_load(3'd6, mr6_with(mr6_upper, mr6_range, 1'b1, point_reg[5:0]));
            end
          end

          ST_VACT: begin
            if (mnt_fire) begin
              state_reg <= ST_ISSUE;
            end else begin
              mnt_load(`SCD_CMD_ACT, train_bg, train_ba, train_row);
            end
          end

          // Samples of one point
          ST_ISSUE: begin
            timer_reg <= rd_timeout;
            case (step_reg)
              STEP_WLVL: begin
                cap_req_reg <= 1'b1;
                timer_reg   <= cap_timeout;
                state_reg   <= ST_CAP;
              end
              STEP_GATE: begin
                if (mnt_fire) begin
                  state_reg <= ST_SLOT;
                end else begin
                  mnt_load(`SCD_CMD_RD, 2'd0, 2'd0, 18'd0);
                end
              end
              STEP_DESKEW: begin
                if (mnt_fire) begin
                  issued_reg <= issued_reg + 4'd1;
                  if (last_sample) begin
                    state_reg <= ST_COLLECT;
                  end
                end else begin
                  mnt_load(`SCD_CMD_RD, 2'd0, 2'd0, 18'd0);
                end
              end
              default: begin
                if (mnt_fire) begin
                  write_half_reg <= !write_half_reg;
                  if (write_half_reg) begin
                    issued_reg <= issued_reg + 4'd1;
                    if (last_sample) begin
                      state_reg <= ST_COLLECT;
                    end
                  end
                end else begin
                  mnt_load(write_half_reg ? `SCD_CMD_RD : `SCD_CMD_WR, train_bg, train_ba, 18'd0);
                end
              end
            endcase
          end

          ST_SLOT: begin
            if (slot_rd) begin
              cap_req_reg <= 1'b1;
              timer_reg   <= cap_timeout;
              state_reg   <= ST_CAP;
            end
          end

          ST_CAP: begin
            if (m_cap_valid || (timer_reg == 8'd0)) begin
              issued_reg <= issued_reg + 4'd1;
              timer_reg  <= rd_timeout;
              state_reg  <= last_sample ? ST_COLLECT : ST_ISSUE;
            end else begin
              timer_reg <= timer_reg - 8'd1;
            end
          end

          // Missing bursts count as failing samples
          ST_COLLECT: begin
            if ((read_out_reg == 5'd0) || ((read_out_reg == 5'd1) && mrd_ours)) begin
              state_reg <= ST_DECIDE;
            end else if (timer_reg == 8'd0) begin
              read_out_reg <= 5'd0;
              state_reg    <= ST_DECIDE;
            end else if (mrd_ours) begin
              timer_reg <= rd_timeout;
            end else begin
              timer_reg <= timer_reg - 8'd1;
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
            sweep_begin;
            if (write_step && phase_reg) begin
              vref_ok_reg <= vref_ok_reg | lane_newly;
            end
            if ((attempt_reg < retries) && any_left) begin
              attempt_reg <= attempt_reg + 4'd1;
              state_reg   <= ST_TAP;
            end else if (write_step && !phase_reg) begin
              res_sel_reg  <= 2'd3;
              index_reg    <= 7'd0;
              res_lane_reg <= 4'd0;
              res_bit_reg  <= 3'd0;
              state_reg    <= ST_RESULT;
            end else begin
              state_reg <= ST_EXIT_PRE;
            end
          end

          // MPR and write leveling modes take no PREA, and their bank is closed
          ST_EXIT_PRE: begin
            if (mnt_fire || !write_step) begin
              state_reg <= ST_EXIT;
            end else begin
              mnt_load(`SCD_CMD_PREA, 2'd0, 2'd0, 18'd1 << 10);
            end
          end

          ST_EXIT: begin
            if (mnt_fire) begin
              if (write_step) begin
                wait_then({1'b0, wait_vrefdqe}, ST_EXIT2);
              end else begin
                wait_then(wait_mod, pause_reg ? ST_PAUSE : ST_RESULT);
              end
            end else begin
              mrs_load(mode_mr, exit_opcode);
            end
            index_reg    <= 7'd0;
            res_lane_reg <= 4'd0;
            res_bit_reg  <= 3'd0;
            res_sel_reg  <= step_reg;
          end

          ST_EXIT2: begin
            if (mnt_fire) begin
              wait_then({1'b0, wait_vrefdqx}, pause_reg ? ST_PAUSE : ST_PDA_ENTRY);
            end else begin
              mrs_load(3'd6, mr6_with(mr6_upper, mr6_range, 1'b0, mr6_value));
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
              index_reg <= index_reg + 7'd1;
              if (rd_rdq) begin
                res_bit_reg <= res_bit_reg + 3'd1;
                if (res_bit_reg == 3'd7) begin
                  res_lane_reg <= res_lane_reg + 4'd1;
                end
              end else begin
                res_lane_reg <= res_lane_reg + 4'd1;
              end
              if (result_last) begin
                index_reg    <= 7'd0;
                res_lane_reg <= 4'd0;
                res_bit_reg  <= 3'd0;
                if (applying_reg) begin
                  res_sel_reg <= res_sel_reg + 2'd1;
                  if (res_sel_reg == 2'd3) begin
                    applying_reg <= 1'b0;
                    busy_reg     <= 1'b0;
                    state_reg    <= ST_IDLE;
                  end
                end else if (write_step) begin
                  phase_reg    <= 1'b1;
                  attempt_reg  <= 4'd0;
                  vref_ok_reg  <= 9'd0;
                  point_reg    <= vref_lo;
                  state_reg    <= ST_TAP;
                end else begin
                  step_advance;
                end
              end
            end else begin
              tap_load(res_lane_reg, rd_rdq ? {1'b0, res_bit_reg} : 4'd0, res_kind, rd_value);
            end
          end

          // Final VREFDQ per device through PDA
          ST_PDA_ENTRY: begin
            device_reg <= 4'd0;
            if (mnt_fire) begin
              wait_then(wait_mod, ST_PDA_SET);
            end else begin
              mrs_load(3'd3, mr3_pda);
            end
          end

          ST_PDA_SET: begin
            if (device_reg == 4'd9) begin
              state_reg <= ST_PDA_EXIT;
            end else if (!vref_ok_reg[device_reg]) begin
              device_reg <= device_reg + 4'd1;
            end else if (mnt_fire) begin
              wait_then({1'b0, wait_vrefdqe}, ST_PDA_CLR);
            end else if (!mnt_valid_reg) begin
              mrs_load(3'd6, mr6_with(mr6_upper, mr6_range, 1'b1, vref_value));
              mnt_pda_reg  <= 1'b1;
              pda_mask_reg <= 9'd1 << device_reg;
            end
          end

          ST_PDA_CLR: begin
            if (mnt_fire) begin
              device_reg <= device_reg + 4'd1;
              wait_then({1'b0, wait_vrefdqx}, ST_PDA_SET);
            end else if (!mnt_valid_reg) begin
              mrs_load(3'd6, mr6_with(mr6_upper, mr6_range, 1'b0, vref_value));
              mnt_pda_reg  <= 1'b1;
              pda_mask_reg <= 9'd1 << device_reg;
            end
          end

          ST_PDA_EXIT: begin
            if (mnt_fire) begin
              wait_then(wait_mod, ST_ADVANCE);
            end else if (!mnt_valid_reg) begin
              mrs_load(3'd3, mr3_normal);
              mnt_pda_reg  <= 1'b1;
              pda_mask_reg <= {`SCD_DQ_BYTES{1'b1}};
            end
          end

          ST_ADVANCE: step_advance;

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

      if (mnt_fire) begin
        mnt_pda_reg <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign trn_pda_mask   = pda_mask_reg;
  assign m_mnt_valid    = mnt_valid_reg;
  assign m_mnt_cmd      = mnt_cmd_reg;
  assign m_mnt_rank     = rank_reg;
  assign m_mnt_bg       = mnt_bg_reg;
  assign m_mnt_ba       = mnt_ba_reg;
  assign m_mnt_addr     = mnt_addr_reg;
  assign m_mnt_tag      = {{(`SCD_TAG_W - 1) {1'b0}}, mnt_pda_reg} << `SCD_TAG_PDA;
  assign m_tap_valid    = tap_valid_reg;
  assign m_tap_rank     = tap_rank_reg;
  assign m_tap_lane     = tap_lane_reg;
  assign m_tap_bit      = tap_bit_reg;
  assign m_tap_kind     = tap_kind_reg;
  assign m_tap_value    = tap_value_reg;
  assign m_cap_req      = cap_req_reg;
  assign m_cap_rank     = rank_reg;
  assign m_cap_kind     = (step_reg == STEP_GATE) ? CAP_GATE : CAP_WLVL;
  assign result_rank    = rank_reg;
  assign result_step    = step_reg;
  assign lane_wr_field  = step_field;
  assign point          = point_reg;
  assign train_busy     = busy_reg;
  assign train_done     = done_reg && init_done;
  assign int_train_fail = fail_int_reg;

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
