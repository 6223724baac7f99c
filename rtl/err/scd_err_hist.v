// ============================================================================
// scd_err_hist.v : command history, rank modes and window contents
// ============================================================================
`include "scd_defs.vh"

module scd_err_hist #(
    parameter RANKS = 2,
    parameter DEPTH = 64
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [  `SCD_TIME_W-1:0] now,
    input wire [              7:0] par_win,
    input wire                     gear_on,
    input wire                     init_busy,
    input wire [`SCD_DQ_BYTES-1:0] init_pda_mask,

    // slot bus
    input wire [                 `SCD_PHASES-1:0] slot_valid,
    input wire [      `SCD_PHASES*`SCD_CMD_W-1:0] slot_cmd,
    input wire [                 `SCD_PHASES-1:0] slot_rank,
    input wire [       `SCD_PHASES*`SCD_BG_W-1:0] slot_bg,
    input wire [       `SCD_PHASES*`SCD_BA_W-1:0] slot_ba,
    input wire [`SCD_PHASES*`SCD_DRAM_ADDR_W-1:0] slot_addr,
    input wire [      `SCD_PHASES*`SCD_SRC_W-1:0] slot_src,
    input wire [      `SCD_PHASES*`SCD_TAG_W-1:0] slot_tag,
    input wire [           `SCD_PHASES*RANKS-1:0] slot_cke,

    // window control
    input wire snap,
    input wire collect,
    input wire clear,

    // command at fault
    output reg                        log_update,
    output reg                        log_valid,
    output reg [      `SCD_CMD_W-1:0] log_cmd,
    output reg                        log_rank,
    output reg [      `SCD_SRC_W-1:0] log_src,
    output reg [       `SCD_BG_W-1:0] log_bg,
    output reg [       `SCD_BA_W-1:0] log_ba,
    output reg [`SCD_DRAM_ADDR_W-1:0] log_addr,
    output reg [     `SCD_TIME_W+1:0] log_time,

    // window contents
    output reg [           RANKS-1:0] ref_win,
    output reg [           RANKS-1:0] zqcs_win,
    output reg [           RANKS-1:0] power_win,
    output reg [           RANKS-1:0] train_win,
    output reg [           RANKS-1:0] drift_win,
    output reg [           RANKS-1:0] doubt_mr3,
    output reg [           RANKS-1:0] doubt_mr1,
    output reg [           RANKS-1:0] doubt_mr6,
    output reg                        init_win,
    output reg [                 2:0] init_index,
    output reg                        sw_win,
    output reg                        sw_rank,
    output reg [                 2:0] sw_index,
    output reg [`SCD_MR_OPCODE_W-1:0] sw_opcode,
    output reg                        sw_pda,
    output reg [   `SCD_DQ_BYTES-1:0] sw_mask,
    output reg [           RANKS-1:0] gear_win,

    // tracked rank state
    output wire [                 RANKS-1:0] mode_mr3,
    output wire [                 RANKS-1:0] mode_mr1,
    output wire [                 RANKS-1:0] mode_mr6,
    output wire [                 RANKS-1:0] mode_pda_on,
    output reg  [RANKS*`SCD_MR_OPCODE_W-1:0] sw_copy_mr3,
    output reg  [RANKS*`SCD_MR_OPCODE_W-1:0] sw_copy_mr1,
    output reg  [RANKS*`SCD_MR_OPCODE_W-1:0] sw_copy_mr6,
    output reg  [      RANKS*`SCD_SRC_W-1:0] mode_owner,
    output reg  [                 RANKS-1:0] rank_cke,
    output reg  [                 RANKS-1:0] rank_sleep,
    output reg  [                 RANKS-1:0] gear_open,
    output reg  [                 RANKS-1:0] gear_sync_due
);

  // ==========================================================================
  // Sizes and fields
  // ==========================================================================
  localparam PHASES = `SCD_PHASES;
  localparam TIME_W = `SCD_TIME_W;
  localparam CK_W = TIME_W + 2;
  localparam CMD_W = `SCD_CMD_W;
  localparam SRC_W = `SCD_SRC_W;
  localparam BG_W = `SCD_BG_W;
  localparam BA_W = `SCD_BA_W;
  localparam ADDR_W = `SCD_DRAM_ADDR_W;
  localparam TAG_W = `SCD_TAG_W;
  localparam OPCODE_W = `SCD_MR_OPCODE_W;
  localparam PTR_W = $clog2(DEPTH);
  localparam AGE_W = 8;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam MR_COUNT = 7;

  localparam [2:0] MR_WLEV = 3'd1;
  localparam [2:0] MR_MPR = 3'd3;
  localparam [2:0] MR_VREF = 3'd6;
  localparam BIT_MPR = 2;
  localparam BIT_PDA = 4;
  localparam BIT_WLEV = 7;
  localparam BIT_VREF = 7;

  localparam [TIME_W-1:0] TIME_HALF = {1'b1, {(TIME_W - 1) {1'b0}}};
  localparam [CK_W-1:0] CK_HALF = {1'b1, {(CK_W - 1) {1'b0}}};

  // Power-up position of each mode register (MR3, MR6, MR5, MR4, MR2, MR1, MR0)
  function automatic [2:0] step_of_mr;
    input [2:0] index;
    begin
      case (index)
        3'd3:    step_of_mr = 3'd0;
        3'd6:    step_of_mr = 3'd1;
        3'd5:    step_of_mr = 3'd2;
        3'd4:    step_of_mr = 3'd3;
        3'd2:    step_of_mr = 3'd4;
        3'd1:    step_of_mr = 3'd5;
        default: step_of_mr = 3'd6;
      endcase
    end
  endfunction

  // ==========================================================================
  // Slot decode
  // ==========================================================================
  reg [RANKS-1:0] ev_ref;
  reg [RANKS-1:0] ev_zqcs;
  reg [RANKS-1:0] ev_power;
  reg [RANKS-1:0] ev_train;
  reg [RANKS-1:0] ev_drift;
  reg [RANKS-1:0] ev_mr3;
  reg [RANKS-1:0] ev_mr1;
  reg [RANKS-1:0] ev_mr6;
  reg [RANKS-1:0] ev_pda;
  reg [RANKS-1:0] ev_sre;
  reg [RANKS-1:0] ev_srx;
  reg [RANKS-1:0] ev_mrs;
  reg [RANKS-1:0] ev_gear;
  reg [RANKS-1:0] ev_sync;
  reg [MR_COUNT-1:0] ev_init;
  reg ev_sw;
  reg ev_sw_rank;
  reg [2:0] ev_sw_index;
  reg [OPCODE_W-1:0] ev_sw_opcode;
  reg ev_sw_pda;
  reg [RANKS*ADDR_W-1:0] mrs_addr;
  reg [RANKS*3-1:0] mrs_index;
  reg [RANKS*SRC_W-1:0] mrs_src;
  reg [RANKS-1:0] mrs_sw;

  reg [CMD_W-1:0] cmd;
  reg [SRC_W-1:0] src;
  reg [2:0] index;
  reg [ADDR_W-1:0] addr;
  reg from_err;
  reg gear_mrs;
  integer phase;
  integer rank;

  always @(*) begin
    ev_ref       = {RANKS{1'b0}};
    ev_zqcs      = {RANKS{1'b0}};
    ev_power     = {RANKS{1'b0}};
    ev_train     = {RANKS{1'b0}};
    ev_drift     = {RANKS{1'b0}};
    ev_sre       = {RANKS{1'b0}};
    ev_srx       = {RANKS{1'b0}};
    ev_mrs       = {RANKS{1'b0}};
    ev_gear      = {RANKS{1'b0}};
    ev_sync      = {RANKS{1'b0}};
    ev_init      = {MR_COUNT{1'b0}};
    ev_sw        = 1'b0;
    ev_sw_rank   = 1'b0;
    ev_sw_index  = 3'd0;
    ev_sw_opcode = {OPCODE_W{1'b0}};
    ev_sw_pda    = 1'b0;
    mrs_addr     = {(RANKS * ADDR_W) {1'b0}};
    mrs_index    = {(RANKS * 3) {1'b0}};
    mrs_src      = {(RANKS * SRC_W) {1'b0}};
    mrs_sw       = {RANKS{1'b0}};
    for (phase = 0; phase < PHASES; phase = phase + 1) begin
      cmd      = slot_cmd[phase*CMD_W+:CMD_W];
      src      = slot_src[phase*SRC_W+:SRC_W];
      index    = {slot_bg[phase*BG_W], slot_ba[phase*BA_W+:BA_W]};
      addr     = slot_addr[phase*ADDR_W+:ADDR_W];
      from_err = (src == `SCD_SRC_ERR);
      gear_mrs = (cmd == `SCD_CMD_MRS) && slot_tag[phase*TAG_W+`SCD_TAG_GEAR];
      for (rank = 0; rank < RANKS; rank = rank + 1) begin
        if (slot_valid[phase] && (slot_rank[phase] == rank[0])) begin
          if ((cmd == `SCD_CMD_REF) && !from_err) ev_ref[rank] = 1'b1;
          if ((cmd == `SCD_CMD_ZQCS) && !from_err) ev_zqcs[rank] = 1'b1;
          if (((cmd == `SCD_CMD_SRE) || (cmd == `SCD_CMD_SRX) || (cmd == `SCD_CMD_PDE) ||
               (cmd == `SCD_CMD_PDX)) && !from_err) begin
            ev_power[rank] = 1'b1;
          end
          if (cmd == `SCD_CMD_SRE) ev_sre[rank] = 1'b1;
          if (cmd == `SCD_CMD_SRX) ev_srx[rank] = 1'b1;
          if (gear_mrs) ev_gear[rank] = 1'b1;
          if (cmd == `SCD_CMD_NOP) ev_sync[rank] = 1'b1;
          if (src == `SCD_SRC_TRAIN) ev_train[rank] = 1'b1;
          if (src == `SCD_SRC_DRIFT) ev_drift[rank] = 1'b1;
          if (cmd == `SCD_CMD_MRS) begin
            ev_mrs[rank] = 1'b1;
            mrs_addr[rank*ADDR_W+:ADDR_W] = addr;
            mrs_index[rank*3+:3] = index;
            mrs_src[rank*SRC_W+:SRC_W] = src;
            mrs_sw[rank]                = (src == `SCD_SRC_INIT) && !init_busy &&
                !slot_tag[phase*TAG_W+`SCD_TAG_PDA] && !gear_mrs;
          end
        end
      end
      if (slot_valid[phase] && (src == `SCD_SRC_INIT) && init_busy) begin
        if ((cmd == `SCD_CMD_MRS) && (index < MR_COUNT)) ev_init[index] = 1'b1;
        if (cmd == `SCD_CMD_ZQCL) ev_init[0] = 1'b1;
      end
      // The gear-down MR3 after self-refresh is no software MRS. A recovery
      // sends it again with its sync pulse.
      if (slot_valid[phase] && (src == `SCD_SRC_INIT) && !init_busy && (cmd == `SCD_CMD_MRS) &&
          !gear_mrs) begin
        ev_sw        = 1'b1;
        ev_sw_rank   = slot_rank[phase];
        ev_sw_index  = index;
        ev_sw_opcode = addr[OPCODE_W-1:0];
        ev_sw_pda    = slot_tag[phase*TAG_W+`SCD_TAG_PDA];
      end
    end
  end

  // ==========================================================================
  // Rank modes, CKE and self-refresh
  // ==========================================================================
  reg [RANKS-1:0] mode_mpr;
  reg [RANKS-1:0] mode_pda;
  reg [RANKS-1:0] mode_wlev;
  reg [RANKS-1:0] mode_vref;
  reg [RANKS-1:0] doubt_pda;

  assign mode_mr3 = mode_mpr | mode_pda;
  assign mode_mr1 = mode_wlev;
  assign mode_mr6 = mode_vref;
  // PDA mode in force or changed in the window, for the MR3 restore
  assign mode_pda_on = mode_pda | doubt_pda;

  genvar r;
  generate
    for (r = 0; r < RANKS; r = r + 1) begin : g_mode
      wire [ADDR_W-1:0] a = mrs_addr[r*ADDR_W+:ADDR_W];
      wire [2:0] mr = mrs_index[r*3+:3];
      wire normal = !(mode_mpr[r] || mode_pda[r] || mode_wlev[r] || mode_vref[r]);
      wire from_other = (mrs_src[r*SRC_W+:SRC_W] != `SCD_SRC_ERR);

      // A mode change by any source but recovery itself is in doubt while it
      // is in the window.
      always @(*) begin
        ev_mr3[r] = ev_mrs[r] && from_other && (mr == MR_MPR) &&
            ((a[BIT_MPR] != mode_mpr[r]) || (a[BIT_PDA] != mode_pda[r]));
        ev_mr1[r] = ev_mrs[r] && from_other && (mr == MR_WLEV) && (a[BIT_WLEV] != mode_wlev[r]);
        ev_mr6[r] = ev_mrs[r] && from_other && (mr == MR_VREF) && (a[BIT_VREF] != mode_vref[r]);
        ev_pda[r] = ev_mrs[r] && from_other && (mr == MR_MPR) && (a[BIT_PDA] != mode_pda[r]);
      end

      // Last software opcode of each mode register, sent to every device
      always @(posedge clk) begin
        if (!rst_n) begin
          sw_copy_mr3[r*OPCODE_W+:OPCODE_W] <= {OPCODE_W{1'b0}};
          sw_copy_mr1[r*OPCODE_W+:OPCODE_W] <= {OPCODE_W{1'b0}};
          sw_copy_mr6[r*OPCODE_W+:OPCODE_W] <= {OPCODE_W{1'b0}};
        end else if (ev_mrs[r] && mrs_sw[r]) begin
          if (mr == MR_MPR) sw_copy_mr3[r*OPCODE_W+:OPCODE_W] <= a[OPCODE_W-1:0];
          if (mr == MR_WLEV) sw_copy_mr1[r*OPCODE_W+:OPCODE_W] <= a[OPCODE_W-1:0];
          if (mr == MR_VREF) sw_copy_mr6[r*OPCODE_W+:OPCODE_W] <= a[OPCODE_W-1:0];
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          mode_mpr[r]                <= 1'b0;
          mode_pda[r]                <= 1'b0;
          mode_wlev[r]               <= 1'b0;
          mode_vref[r]               <= 1'b0;
          mode_owner[r*SRC_W+:SRC_W] <= `SCD_SRC_SCHED;
          rank_cke[r]                <= 1'b0;
          rank_sleep[r]              <= 1'b0;
          gear_open[r]               <= 1'b0;
          gear_sync_due[r]           <= 1'b0;
        end else begin
          // Gear-down entry from a self-refresh exit or a gear-down MR3 to
          // its sync pulse
          if (ev_sync[r]) begin
            gear_open[r]     <= 1'b0;
            gear_sync_due[r] <= 1'b0;
          end
          if ((ev_srx[r] && gear_on) || ev_gear[r]) begin
            gear_open[r] <= 1'b1;
          end
          if (ev_gear[r]) begin
            gear_sync_due[r] <= 1'b1;
          end

          if (ev_mrs[r]) begin
            if (normal) begin
              mode_owner[r*SRC_W+:SRC_W] <= mrs_src[r*SRC_W+:SRC_W];
            end
            if (mr == MR_MPR) begin
              mode_mpr[r] <= a[BIT_MPR];
              mode_pda[r] <= a[BIT_PDA];
            end
            if (mr == MR_WLEV) begin
              mode_wlev[r] <= a[BIT_WLEV];
            end
            if (mr == MR_VREF) begin
              mode_vref[r] <= a[BIT_VREF];
            end
          end
          rank_cke[r] <= slot_cke[(PHASES-1)*RANKS+r];
          if (ev_sre[r]) begin
            rank_sleep[r] <= 1'b1;
          end else if (ev_srx[r]) begin
            rank_sleep[r] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Event ages
  // ==========================================================================
  // Each kind of event keeps the clocks since its last occurrence, which is
  // 0 in the clock after the event. At the snapshot in T0 an event of
  // T0 - n has age n - 1, so ages below PAR_WIN mark T0 - PAR_WIN to T0 - 1.
  // The events of T0 itself and of the recovery are marked as they happen.
  localparam KINDS = 10 * RANKS + MR_COUNT + 1;

  wire [KINDS-1:0] events = {
    ev_sw,
    ev_gear,
    ev_pda,
    ev_init,
    ev_mr6,
    ev_mr1,
    ev_mr3,
    ev_drift,
    ev_train,
    ev_power,
    ev_zqcs,
    ev_ref
  };
  reg [KINDS-1:0] marks_reg;
  wire [KINDS-1:0] recent;

  genvar k;
  generate
    for (k = 0; k < KINDS; k = k + 1) begin : g_age
      reg [AGE_W-1:0] age_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          age_reg <= AGE_MAX;
        end else if (events[k]) begin
          age_reg <= {AGE_W{1'b0}};
        end else if (age_reg != AGE_MAX) begin
          age_reg <= age_reg + 1'b1;
        end
      end

      assign recent[k] = (age_reg < par_win);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      marks_reg <= {KINDS{1'b0}};
    end else begin
      marks_reg <= marks_reg | ((snap || collect) ? events : {KINDS{1'b0}}) |
          (snap ? recent : {KINDS{1'b0}});
    end
  end

  // Software MRS of the window
  always @(posedge clk) begin
    if (!rst_n) begin
      sw_rank   <= 1'b0;
      sw_index  <= 3'd0;
      sw_opcode <= {OPCODE_W{1'b0}};
      sw_pda    <= 1'b0;
      sw_mask   <= {`SCD_DQ_BYTES{1'b0}};
    end else if (ev_sw) begin
      sw_rank   <= ev_sw_rank;
      sw_index  <= ev_sw_index;
      sw_opcode <= ev_sw_opcode;
      sw_pda    <= ev_sw_pda;
      sw_mask   <= init_pda_mask;
    end
  end

  // Earliest power-up step in the window
  reg     [MR_COUNT-1:0] init_marks;
  reg     [         2:0] step;
  integer                mr_index;

  always @(*) begin
    ref_win    = marks_reg[0*RANKS+:RANKS];
    zqcs_win   = marks_reg[1*RANKS+:RANKS];
    power_win  = marks_reg[2*RANKS+:RANKS];
    train_win  = marks_reg[3*RANKS+:RANKS];
    drift_win  = marks_reg[4*RANKS+:RANKS];
    doubt_mr3  = marks_reg[5*RANKS+:RANKS];
    doubt_mr1  = marks_reg[6*RANKS+:RANKS];
    doubt_mr6  = marks_reg[7*RANKS+:RANKS];
    init_marks = marks_reg[8*RANKS+:MR_COUNT];
    doubt_pda  = marks_reg[8*RANKS+MR_COUNT+:RANKS];
    gear_win   = marks_reg[9*RANKS+MR_COUNT+:RANKS];
    sw_win     = marks_reg[KINDS-1];
    init_win   = |init_marks;
    init_index = 3'd0;
    step       = 3'd7;
    for (mr_index = 0; mr_index < MR_COUNT; mr_index = mr_index + 1) begin
      if (init_marks[mr_index] && (step_of_mr(mr_index[2:0]) < step)) begin
        step       = step_of_mr(mr_index[2:0]);
        init_index = mr_index[2:0];
      end
    end
  end

  // ==========================================================================
  // History ring
  // ==========================================================================
  reg [       DEPTH-1:0] entry_valid;
  reg [  DEPTH*CK_W-1:0] entry_time;
  reg [ DEPTH*CMD_W-1:0] entry_cmd;
  reg [       DEPTH-1:0] entry_rank;
  reg [ DEPTH*SRC_W-1:0] entry_src;
  reg [  DEPTH*BG_W-1:0] entry_bg;
  reg [  DEPTH*BA_W-1:0] entry_ba;
  reg [DEPTH*ADDR_W-1:0] entry_addr;
  reg [       PTR_W-1:0] head_reg;

  reg [PHASES*PTR_W-1:0] slot_pos;
  reg [       PTR_W-1:0] pos;
  reg [       PTR_W-1:0] head_next;

  always @(*) begin
    pos = head_reg;
    for (phase = 0; phase < PHASES; phase = phase + 1) begin
      slot_pos[phase*PTR_W+:PTR_W] = pos;
      if (slot_valid[phase]) pos = pos + 1'b1;
    end
    head_next = pos;
  end

  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      reg [PHASES-1:0] hit;
      integer p;

      always @(*) begin
        for (p = 0; p < PHASES; p = p + 1) begin
          hit[p] = slot_valid[p] && (slot_pos[p*PTR_W+:PTR_W] == e[PTR_W-1:0]);
        end
      end

      // An entry is dropped half a time wrap after it was written, so its
      // stored time never aliases into a later window.
      wire expired = ((now - entry_time[e*CK_W+2+:TIME_W]) == TIME_HALF);

      always @(posedge clk) begin
        if (!rst_n) begin
          entry_valid[e] <= 1'b0;
        end else if (|hit) begin
          entry_valid[e] <= 1'b1;
        end else if (expired) begin
          entry_valid[e] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          entry_time[e*CK_W+:CK_W]     <= {CK_W{1'b0}};
          entry_cmd[e*CMD_W+:CMD_W]    <= {CMD_W{1'b0}};
          entry_rank[e]                <= 1'b0;
          entry_src[e*SRC_W+:SRC_W]    <= {SRC_W{1'b0}};
          entry_bg[e*BG_W+:BG_W]       <= {BG_W{1'b0}};
          entry_ba[e*BA_W+:BA_W]       <= {BA_W{1'b0}};
          entry_addr[e*ADDR_W+:ADDR_W] <= {ADDR_W{1'b0}};
        end else begin
          for (p = 0; p < PHASES; p = p + 1) begin
            if (hit[p]) begin
              entry_time[e*CK_W+:CK_W]     <= {now, p[1:0]};
              entry_cmd[e*CMD_W+:CMD_W]    <= slot_cmd[p*CMD_W+:CMD_W];
              entry_rank[e]                <= slot_rank[p];
              entry_src[e*SRC_W+:SRC_W]    <= slot_src[p*SRC_W+:SRC_W];
              entry_bg[e*BG_W+:BG_W]       <= slot_bg[p*BG_W+:BG_W];
              entry_ba[e*BA_W+:BA_W]       <= slot_ba[p*BA_W+:BA_W];
              entry_addr[e*ADDR_W+:ADDR_W] <= slot_addr[p*ADDR_W+:ADDR_W];
            end
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg <= {PTR_W{1'b0}};
    end else begin
      head_reg <= head_next;
    end
  end

  // ==========================================================================
  // Command at fault
  // ==========================================================================
  // The snapshot marks the entries in the parity window, and the next clock
  // names the oldest of them. Entries are in time order, so the oldest is
  // the one whose predecessor in the ring is outside the window, or the
  // entry at the head when the whole ring is in the window.
  //
  // The commands of the snapshot clock reach the ring only at its end, from
  // the saved head on. With no older entry in the window, the first of them
  // is the oldest, and it is read from the saved head in the next clock.
  wire    [ CK_W-1:0] since_ck = {now - {{(TIME_W - 8) {1'b0}}, par_win}, 2'b00};
  reg     [DEPTH-1:0] in_window_reg;
  reg                 pick_reg;
  reg     [PTR_W-1:0] head_snap_reg;
  reg                 slot_snap_reg;
  reg     [DEPTH-1:0] in_window;
  reg     [PTR_W-1:0] oldest;
  reg                 found;
  reg     [ CK_W-1:0] offset;
  integer             i;

  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      offset    = entry_time[i*CK_W+:CK_W] - since_ck;
      in_window[i] = entry_valid[i] && (offset < CK_HALF);
    end
  end

  always @(*) begin
    found  = 1'b0;
    oldest = head_snap_reg;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (in_window_reg[i] && !in_window_reg[(i+DEPTH-1)%DEPTH] && !found) begin
        found  = 1'b1;
        oldest = i[PTR_W-1:0];
      end
    end
    if (&in_window_reg) begin
      found  = 1'b1;
      oldest = head_snap_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_window_reg <= {DEPTH{1'b0}};
      pick_reg      <= 1'b0;
      head_snap_reg <= {PTR_W{1'b0}};
      slot_snap_reg <= 1'b0;
      log_update    <= 1'b0;
      log_valid     <= 1'b0;
      log_cmd       <= {CMD_W{1'b0}};
      log_rank      <= 1'b0;
      log_src       <= {SRC_W{1'b0}};
      log_bg        <= {BG_W{1'b0}};
      log_ba        <= {BA_W{1'b0}};
      log_addr      <= {ADDR_W{1'b0}};
      log_time      <= {CK_W{1'b0}};
    end else begin
      pick_reg   <= snap;
      log_update <= pick_reg;
      if (snap) begin
        in_window_reg <= in_window;
        head_snap_reg <= head_reg;
        slot_snap_reg <= |slot_valid;
      end
      if (pick_reg) begin
        log_valid <= found || slot_snap_reg;
        log_cmd   <= entry_cmd[oldest*CMD_W+:CMD_W];
        log_rank  <= entry_rank[oldest];
        log_src   <= entry_src[oldest*SRC_W+:SRC_W];
        log_bg    <= entry_bg[oldest*BG_W+:BG_W];
        log_ba    <= entry_ba[oldest*BA_W+:BA_W];
        log_addr  <= entry_addr[oldest*ADDR_W+:ADDR_W];
        log_time  <= entry_time[oldest*CK_W+:CK_W];
      end
    end
  end

endmodule
