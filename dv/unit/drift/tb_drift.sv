// ============================================================================
// tb_drift.sv : scd_drift unit testbench
// ============================================================================
`timescale 1ns / 1ps
`include "scd_defs.vh"

module tb_drift;

  // ==========================================================================
  // Sizes and settings
  // ==========================================================================
  localparam int RANKS = 2;
  localparam int LANES = 9;
  localparam int WATCHDOG = 2000000;
  localparam int KIND_RDOFS = 4;
  localparam int KIND_PROBE = 5;
  localparam int TMOD_CK = 24;
  localparam int WAIT_MOD = (TMOD_CK + 3) / 4;
  localparam int RANGE = 12;
  localparam int MEAS = 5;
  localparam int SAMPLES = 3;
  localparam int OFFSETS = 2 * RANGE + 1;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  logic [         `SCD_CFG_TIM_W-1:0]   cfg_tim;
  logic [          `SCD_CFG_MR_W-1:0]   cfg_mr;
  logic [            `SCD_FEAT_W-1:0]   cfg_feat;
  logic                                 train_done;
  logic [                  RANKS-1:0]   maint_ok;
  logic [                  RANKS-1:0]   maint_abort;
  logic [                  RANKS-1:0]   drift_restart;
  logic                                 halt;
  logic [                        7:0]   trn_settle;
  logic [            `SCD_PHASES-1:0]   slot_valid;
  logic [`SCD_PHASES*`SCD_CMD_W-1:0]    slot_cmd;
  logic [            `SCD_PHASES-1:0]   slot_rank;
  logic [`SCD_PHASES*`SCD_SRC_W-1:0]    slot_src;
  logic                                 mrd_valid;
  logic [             `SCD_SRC_W-1:0]   mrd_src;
  logic [            `SCD_BURST_W-1:0]  mrd_data;
  logic [       `SCD_BURST_MASK_W-1:0]  mrd_dbi_n;
  logic                                 m_mnt_valid;
  logic [             `SCD_CMD_W-1:0]   m_mnt_cmd;
  logic                                 m_mnt_rank;
  logic [              `SCD_BG_W-1:0]   m_mnt_bg;
  logic [              `SCD_BA_W-1:0]   m_mnt_ba;
  logic [       `SCD_DRAM_ADDR_W-1:0]   m_mnt_addr;
  logic [             `SCD_TAG_W-1:0]   m_mnt_tag;
  logic                                 m_mnt_ready;
  logic                                 m_tap_valid;
  logic                                 m_tap_ready;
  logic                                 m_tap_rank;
  logic [                        3:0]   m_tap_lane;
  logic [                        3:0]   m_tap_bit;
  logic [                        2:0]   m_tap_kind;
  logic [                        7:0]   m_tap_value;
  logic                                 trn_reg_wr;
  logic [        `SCD_APB_ADDR_W-1:0]   xreg_addr;
  logic [                       31:0]   xreg_wdata;
  logic [                       31:0]   drift_reg_rdata;
  logic                                 drift_reg_hit;
  logic [                  RANKS-1:0]   drift_busy;
  logic [                  RANKS-1:0]   drift_hold;

  scd_drift #(
      .RANKS(RANKS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_tim        (cfg_tim),
      .cfg_mr         (cfg_mr),
      .cfg_feat       (cfg_feat),
      .train_done     (train_done),
      .maint_ok       (maint_ok),
      .maint_abort    (maint_abort),
      .drift_restart  (drift_restart),
      .halt           (halt),
      .trn_settle     (trn_settle),
      .slot_valid     (slot_valid),
      .slot_cmd       (slot_cmd),
      .slot_rank      (slot_rank),
      .slot_src       (slot_src),
      .mrd_valid      (mrd_valid),
      .mrd_src        (mrd_src),
      .mrd_data       (mrd_data),
      .mrd_dbi_n      (mrd_dbi_n),
      .m_mnt_valid    (m_mnt_valid),
      .m_mnt_cmd      (m_mnt_cmd),
      .m_mnt_rank     (m_mnt_rank),
      .m_mnt_bg       (m_mnt_bg),
      .m_mnt_ba       (m_mnt_ba),
      .m_mnt_addr     (m_mnt_addr),
      .m_mnt_tag      (m_mnt_tag),
      .m_mnt_ready    (m_mnt_ready),
      .m_tap_valid    (m_tap_valid),
      .m_tap_ready    (m_tap_ready),
      .m_tap_rank     (m_tap_rank),
      .m_tap_lane     (m_tap_lane),
      .m_tap_bit      (m_tap_bit),
      .m_tap_kind     (m_tap_kind),
      .m_tap_value    (m_tap_value),
      .trn_reg_wr     (trn_reg_wr),
      .xreg_addr      (xreg_addr),
      .xreg_wdata     (xreg_wdata),
      .drift_reg_rdata(drift_reg_rdata),
      .drift_reg_hit  (drift_reg_hit),
      .drift_busy     (drift_busy),
      .drift_hold     (drift_hold)
  );

  always #1.25 clk = ~clk;

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  longint cyc = 0;
  int errors = 0;
  int unsigned seed = 1;

  function automatic void fail(input string what);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cyc, what);
    if ($test$plusargs("first_error_fatal")) $fatal(1, "stopped at the first error");
  endfunction

  initial begin
    #(2.5 * WATCHDOG);
    $display("TEST tb_drift FAIL: watchdog expired");
    $fatal(1);
  end

  always @(posedge clk) cyc <= cyc + 1;

  // ==========================================================================
  // PHY and device stand-in
  // ==========================================================================
  // The read eye of a lane is centred on eye_pos; the lane passes a read
  // when RDOFS + PROBE lies within eye_half of it.
  int  eye_pos [RANKS][LANES];
  int  eye_half[RANKS][LANES];
  int  rdofs   [RANKS][LANES];
  int  probe   [RANKS][LANES];
  int  noise_pct = 10;
  bit  mpr     [RANKS];
  bit  freeze;
  longint exit_at[RANKS];
  longint mpr_since[RANKS];
  int  rdofs_writes;
  int  entries;
  int  exits;
  int  late_zero;
  int  late_other;
  int  mr3_copy[RANKS];

  typedef struct {
    longint due;
    logic [`SCD_BURST_W-1:0] data;
    logic [`SCD_BURST_MASK_W-1:0] dbi_n;
  } burst_t;
  burst_t rd_queue[$];

  // ==========================================================================
  // Reference measurement
  // ==========================================================================
  // The votes returned at every PROBE offset are kept, and the rules of the
  // drift section of the specification give the expected move of each lane.
  // The direction is not checked against the eye, because noise that splits
  // the passing run of most measurements on one side moves a lane away from
  // it by those rules.
  typedef struct {
    int centre[LANES];
    bit valid[LANES];
  } meas_t;

  int    sweep_votes[RANKS][LANES][OFFSETS];
  int    sweep_reads[RANKS][OFFSETS];
  bit    sweep_void [RANKS];
  meas_t meas_done  [RANKS][$];
  bit    round_open [RANKS];
  int    round_move [RANKS][LANES];
  bit    round_moved[RANKS][LANES];
  int    round_count[RANKS];

  function automatic void sweep_clear(input int r);
    for (int o = 0; o < OFFSETS; o++) begin
      sweep_reads[r][o] = 0;
      for (int l = 0; l < LANES; l++) sweep_votes[r][l][o] = 0;
    end
    sweep_void[r] = 0;
  endfunction

  // Centre of the first longest passing run, rounded down
  function automatic meas_t sweep_result(input int r);
    meas_t m;
    for (int l = 0; l < LANES; l++) begin
      int run_start;
      int run_length;
      int best_start;
      int best_length;
      run_start   = 0;
      run_length  = 0;
      best_start  = 0;
      best_length = 0;
      for (int o = 0; o < OFFSETS; o++) begin
        if (2 * sweep_votes[r][l][o] > SAMPLES) begin
          if (run_length == 0) run_start = o;
          run_length++;
          if (run_length > best_length) begin
            best_start  = run_start;
            best_length = run_length;
          end
        end else begin
          run_length = 0;
        end
      end
      m.centre[l] = best_start - RANGE + (best_length - 1) / 2;
      m.valid[l]  = (best_length != 0) && (best_start != 0) && (best_start + best_length != OFFSETS);
    end
    return m;
  endfunction

  // A sweep counts when every offset was read and no stop came during it
  function automatic void sweep_end(input int r);
    bit full;
    full = !sweep_void[r];
    for (int o = 0; o < OFFSETS; o++) if (sweep_reads[r][o] != SAMPLES) full = 0;
    if (!full) return;
    meas_done[r].push_back(sweep_result(r));
    if (meas_done[r].size() < MEAS) return;
    // Insertion sort: the queue sort method of the simulator orders int as
    // unsigned
    for (int l = 0; l < LANES; l++) begin
      int centres[MEAS];
      bit valid;
      valid = 1;
      for (int m = 0; m < MEAS; m++) begin
        int c;
        int k;
        c = meas_done[r][m].centre[l];
        valid &= meas_done[r][m].valid[l];
        for (k = m; k > 0 && centres[k-1] > c; k--) centres[k] = centres[k-1];
        centres[k] = c;
      end
      round_move[r][l] = !valid ? 0 : (centres[MEAS/2] > 0) ? 1 : (centres[MEAS/2] < 0) ? -1 : 0;
      round_moved[r][l] = 0;
    end
    round_open[r] = 1;
    round_count[r]++;
    meas_done[r].delete();
  endfunction

  // Every move of a finished round is placed before the next MPR entry
  function automatic void round_check();
    for (int r = 0; r < RANKS; r++) begin
      if (!round_open[r]) continue;
      for (int l = 0; l < LANES; l++)
        if (round_move[r][l] != 0 && !round_moved[r][l])
          fail($sformatf("RDOFS rank %0d lane %0d not moved by %0d", r, l, round_move[r][l]));
      round_open[r] = 0;
    end
  endfunction

  always @(posedge clk) begin
    for (int r = 0; r < RANKS; r++)
      if (rst_n && drift_busy[r] && (maint_abort[r] || drift_restart[r] || !train_done || halt)) sweep_void[r] = 1;
    if (rst_n && !train_done && !(m_tap_valid && m_tap_kind == KIND_RDOFS)) begin
      for (int r = 0; r < RANKS; r++) begin
        meas_done[r].delete();
        round_open[r] = 0;
      end
    end
  end

  // Taps: one-tap rule checked against the reference copy. A PROBE write
  // offered while MPR mode was on cannot be withdrawn, so it may complete
  // after a restart has left MPR mode.
  bit tap_waiting;
  bit tap_offered_in_mpr;
  bit tap_manual;

  always @(posedge clk) begin
    if (rst_n && m_tap_valid && m_tap_ready) begin
      int r;
      r = m_tap_rank;
      if (!train_done) begin
        if (m_tap_kind == KIND_PROBE && m_tap_value == 0 && drift_busy[r]) late_zero++;
        else late_other++;
      end
      if (m_tap_kind == KIND_PROBE) begin
        if (m_tap_lane != 4'hF) fail("PROBE write not to every lane");
        for (int l = 0; l < LANES; l++) probe[r][l] = $signed(m_tap_value);
        if ($signed(m_tap_value) != 0 && !mpr[r] && !(tap_waiting && tap_offered_in_mpr))
          fail("PROBE moved outside MPR mode");
      end else if (m_tap_kind == KIND_RDOFS) begin
        int v;
        v = $signed(m_tap_value);
        if (m_tap_lane > 8) fail("RDOFS write to a bad lane");
        else begin
          if (v - rdofs[r][m_tap_lane] > 1 || rdofs[r][m_tap_lane] - v > 1)
            fail($sformatf("RDOFS rank %0d lane %0d moved from %0d to %0d", r, m_tap_lane,
                           rdofs[r][m_tap_lane], v));
          if (drift_busy[r]) fail("RDOFS written during a measurement");
          if (!round_open[r]) fail($sformatf("RDOFS rank %0d lane %0d moved with no round finished", r, m_tap_lane));
          else if (round_moved[r][m_tap_lane]) fail($sformatf("RDOFS rank %0d lane %0d moved twice", r, m_tap_lane));
          else if (v - rdofs[r][m_tap_lane] != round_move[r][m_tap_lane])
            fail($sformatf("RDOFS rank %0d lane %0d moved by %0d, the sweeps give %0d", r, m_tap_lane,
                           v - rdofs[r][m_tap_lane], round_move[r][m_tap_lane]));
          round_moved[r][m_tap_lane] = 1;
          rdofs[r][m_tap_lane] = v;
          rdofs_writes++;
        end
      end else begin
        fail($sformatf("drift wrote tap kind %0d", m_tap_kind));
      end
    end
    if (m_tap_valid && !tap_waiting) tap_offered_in_mpr = mpr[m_tap_rank];
    tap_waiting = rst_n && m_tap_valid && !m_tap_ready;
    if (!tap_manual) m_tap_ready <= ($urandom_range(3, 0) != 0);
  end

  // Maintenance port
  always @(posedge clk) begin
    if (rst_n && m_mnt_valid && m_mnt_ready) begin
      int r;
      int mr;
      r  = m_mnt_rank;
      mr = {m_mnt_bg[0], m_mnt_ba};
      if (!drift_busy[r]) fail("command on a rank drift does not hold");
      if (!maint_ok[r] && !mpr[r] && m_mnt_cmd != `SCD_CMD_MRS && m_mnt_cmd != `SCD_CMD_PREA)
        fail("command without maint_ok");
      if (m_mnt_tag != 0) fail("drift command with a tag");
      case (m_mnt_cmd)
        `SCD_CMD_PREA: ;
        `SCD_CMD_MRS: begin
          if (mr != 3) fail($sformatf("drift MRS to MR%0d", mr));
          if ((m_mnt_addr & ~18'h1817) != (mr3_copy[r] & ~18'h1817)) fail("MR3 opcode not from the copy");
          if (m_mnt_addr[2]) begin
            round_check();
            sweep_clear(r);
            entries++;
            mpr[r] = 1;
            mpr_since[r] = cyc;
          end else begin
            exits++;
            sweep_end(r);
            mpr[r] = 0;
            exit_at[r] = cyc;
            if (probe[r][0] != 0) fail($sformatf("MPR mode left with PROBE at %0d", probe[r][0]));
          end
        end
        `SCD_CMD_RD: begin
          burst_t b;
          if (!mpr[r]) fail("drift RD outside MPR mode");
          if (cyc - mpr_since[r] < WAIT_MOD) fail("RD before tMOD after MPR entry");
          for (int l = 0; l < LANES; l++) begin
            int d;
            bit good;
            d = rdofs[r][l] + probe[r][l] - eye_pos[r][l];
            good = (d <= eye_half[r][l]) && (d >= -eye_half[r][l]);
            if ($urandom_range(99, 0) < noise_pct) good = !good;
            if (probe[r][l] >= -RANGE && probe[r][l] <= RANGE) begin
              if (l == 0) sweep_reads[r][probe[r][l]+RANGE]++;
              if (good) sweep_votes[r][l][probe[r][l]+RANGE]++;
            end
            for (int beat = 0; beat < 8; beat++) begin
              bit v;
              v = (8'h55 >> (7 - beat)) & 1;
              b.data[beat*72+l*8+:8] = {8{good ? v : !v}};
              b.dbi_n[beat*9+l] = ($urandom_range(3, 0) != 0);
              if (!b.dbi_n[beat*9+l]) b.data[beat*72+l*8+:8] = ~b.data[beat*72+l*8+:8];
            end
          end
          b.due = cyc + 8 + $urandom_range(4, 0);
          rd_queue.push_back(b);
        end
        default: fail($sformatf("drift command %0d", m_mnt_cmd));
      endcase
    end
    m_mnt_ready <= ($urandom_range(9, 0) < 7) && !freeze;
  end

  // Traffic hold while the rank is in MPR mode or PROBE is away from 0. The
  // hold is a register, so it may follow the MPR entry by one clock. A mode
  // restore of the stand-in leaves PROBE where the measurement left it.
  bit mpr_q[RANKS];
  always @(posedge clk) begin
    for (int r = 0; r < RANKS; r++) begin
      if (rst_n && probe[r][0] != 0 && !drift_hold[r])
        fail($sformatf("rank %0d not held from traffic with PROBE at %0d", r, probe[r][0]));
      if (rst_n && mpr[r] && mpr_q[r] && !drift_hold[r] && !halt)
        fail($sformatf("rank %0d not held from traffic in MPR mode", r));
      mpr_q[r] = mpr[r];
    end
  end

  // Release only after tMOD following the MPR exit
  logic [RANKS-1:0] busy_q;
  always @(posedge clk) begin
    busy_q <= drift_busy;
    for (int r = 0; r < RANKS; r++) begin
      if (busy_q[r] && !drift_busy[r]) begin
        if (mpr[r] && !halt) fail($sformatf("rank %0d released in MPR mode", r));
        if (probe[r][0] != 0) fail($sformatf("rank %0d released with PROBE at %0d", r, probe[r][0]));
        if (cyc - exit_at[r] < WAIT_MOD && exit_at[r] > mpr_since[r])
          fail($sformatf("rank %0d released %0d clocks after the MPR exit", r, cyc - exit_at[r]));
      end
    end
  end

  always @(posedge clk) begin
    mrd_valid <= 1'b0;
    mrd_src   <= `SCD_SRC_TRAIN;
    if (rd_queue.size() > 0 && rd_queue[0].due <= cyc) begin
      burst_t b;
      b = rd_queue.pop_front();
      mrd_valid <= 1'b1;
      mrd_src   <= `SCD_SRC_DRIFT;
      mrd_data  <= b.data;
      mrd_dbi_n <= b.dbi_n;
    end else if ($urandom_range(99, 0) == 0) begin
      mrd_valid <= 1'b1;
      mrd_data  <= '0;
      mrd_dbi_n <= '1;
    end
  end

  // ==========================================================================
  // Settle wait before the MPR exit
  // ==========================================================================
  // Every MPR exit that follows a PROBE write to 0 must come TRN_WAIT1.SETTLE
  // clocks or more after that write's handshake. The first short exit at
  // each settle time is reported as an error, and the rest are counted.
  longint zero_at[RANKS];
  bit     zero_open[RANKS];
  int     settle_checks;
  int     settle_short;
  int     settle_reported = -1;
  longint settle_min_gap = -1;

  always @(posedge clk) begin
    if (rst_n && m_tap_valid && m_tap_ready && m_tap_kind == KIND_PROBE && m_tap_value == 0) begin
      zero_at[m_tap_rank]   = cyc;
      zero_open[m_tap_rank] = 1;
    end
    if (rst_n && m_mnt_valid && m_mnt_ready && m_mnt_cmd == `SCD_CMD_MRS && !m_mnt_addr[2]) begin
      if (zero_open[m_mnt_rank]) begin
        longint gap;
        gap = cyc - zero_at[m_mnt_rank];
        settle_checks++;
        if (trn_settle >= 40 && (settle_min_gap < 0 || gap < settle_min_gap)) settle_min_gap = gap;
        if (gap < trn_settle) begin
          settle_short++;
          if (settle_reported != trn_settle) begin
            settle_reported = trn_settle;
            fail($sformatf("MPR exit of rank %0d %0d clocks after the PROBE write to 0, settle %0d",
                           m_mnt_rank, gap, trn_settle));
          end
        end
      end
      zero_open[m_mnt_rank] = 0;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  task automatic reg_write(input int addr, input int data);
    @(negedge clk);
    trn_reg_wr = 1'b1;
    xreg_addr  = addr;
    xreg_wdata = data;
    @(negedge clk);
    trn_reg_wr = 1'b0;
  endtask

  function automatic int rdofs_field(input int data);
    byte field;
    field = data[7:0];
    return field;
  endfunction

  task automatic reg_read(input int addr, output int data);
    @(negedge clk);
    xreg_addr = addr;
    #0.1;
    if (!drift_reg_hit) fail($sformatf("register %03x not hit", addr));
    data = drift_reg_rdata;
  endtask


  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int value;
    int far;
    int aborts_before;
    int entries_before;
    int exits_before;
    int checks_before;
    int probe_zeros;
    longint t0;
    longint late_request;
    longint late_take;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    cfg_tim = '0;
    cfg_tim[`SCD_TIM_MOD] = TMOD_CK;
    cfg_mr = '0;
    for (int r = 0; r < RANKS; r++) begin
      mr3_copy[r] = 18'h00600 + r * 18'h200;
      cfg_mr[(r*7+3)*32+:18] = mr3_copy[r];
      for (int l = 0; l < LANES; l++) begin
        eye_pos[r][l] = $urandom_range(6, 0) - 3;
        eye_half[r][l] = $urandom_range(7, 4);
        rdofs[r][l] = 0;
        probe[r][l] = 0;
      end
    end
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_TWO_RANKS] = 1'b1;
    cfg_feat[`SCD_FEAT_DRIFT] = 1'b1;
    train_done = 1'b0;
    maint_ok = '1;
    maint_abort = '0;
    drift_restart = '0;
    halt = 1'b0;
    trn_settle = 8'd4;
    slot_valid = '0;
    slot_cmd = '0;
    slot_rank = '0;
    slot_src = '0;
    trn_reg_wr = 1'b0;
    xreg_addr = '0;
    xreg_wdata = '0;
    mrd_valid = 1'b0;
    mrd_src = '0;
    mrd_data = '0;
    mrd_dbi_n = '1;
    freeze = 0;

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    train_done = 1'b1;

    // ------------------------------------------------------------------------
    // Off after reset
    // ------------------------------------------------------------------------
    reg_read(12'h700, value);
    if (value != 32'h03E8_0C0A) fail($sformatf("DRIFT_CFG reset %08x", value));
    repeat (20000) @(posedge clk);
    if (entries != 0) fail("drift ran while disabled");

    // ------------------------------------------------------------------------
    // Tracking a slow ramp with 10 % noise
    // ------------------------------------------------------------------------
    reg_write(12'h700, (4 << 16) | (RANGE << 8) | (MEAS << 1) | 1);
    for (int step = 0; step < 6; step++) begin
      repeat (25000) @(posedge clk);
      for (int r = 0; r < RANKS; r++) begin
        int l;
        l = $urandom_range(LANES - 1, 0);
        eye_pos[r][l] = eye_pos[r][l] + ($urandom_range(1, 0) ? 1 : -1);
      end
    end
    repeat (60000) @(posedge clk);
    far = 0;
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        if (rdofs[r][l] - eye_pos[r][l] > 1 || eye_pos[r][l] - rdofs[r][l] > 1) begin
          far++;
          $display("MISS rank %0d lane %0d RDOFS %0d, eye %0d", r, l, rdofs[r][l], eye_pos[r][l]);
        end
        reg_read(12'h740 + 12'h40 * r + 4 * l, value);
        if ($signed(value[7:0]) != rdofs[r][l]) fail($sformatf("DRIFT_LANE rank %0d lane %0d %08x", r, l, value));
      end
    end
    if (far != 0) fail($sformatf("%0d lanes not within one tap of the eye", far));
    $display("tracking: %0d RDOFS writes", rdofs_writes);

    // ------------------------------------------------------------------------
    // maint_abort during a measurement: MPR left, tMOD, no tap moved
    // ------------------------------------------------------------------------
    reg_read(12'h708, aborts_before);
    for (int k = 0; k < 3; k++) begin
      int writes_before;
      int r;
      r = k % 2;
      wait (drift_busy[r] && mpr[r]);
      repeat ($urandom_range(200, 1)) @(posedge clk);
      writes_before = rdofs_writes;
      @(negedge clk);
      maint_abort[r] = 1'b1;
      t0 = cyc;
      while (drift_busy[r] && cyc - t0 < 200) @(posedge clk);
      if (drift_busy[r]) fail("drift did not release the rank after maint_abort");
      if (mpr[r]) fail("MPR mode not left after maint_abort");
      if (probe[r][0] != 0) fail("PROBE not 0 after maint_abort");
      repeat (300) begin
        @(posedge clk);
        if (drift_busy[r]) fail("drift took the rank while maint_abort is high");
      end
      if (rdofs_writes != writes_before) fail("a tap moved after an aborted measurement");
      @(negedge clk);
      maint_abort[r] = 1'b0;
    end
    reg_read(12'h708, value);
    if (value[15:8] - aborts_before[15:8] != 3) fail($sformatf("DRIFT_STATUS aborts %08x", value));

    // ------------------------------------------------------------------------
    // Self-refresh entry pending: maint_ok low freezes drift
    // ------------------------------------------------------------------------
    wait (!drift_busy[0] && !drift_busy[1]);
    @(negedge clk);
    maint_ok = '0;
    entries_before = entries;
    repeat (20000) @(posedge clk);
    if (entries != entries_before) fail("drift entered MPR mode while maint_ok was low");
    @(negedge clk);
    maint_ok = '1;

    // ------------------------------------------------------------------------
    // drift_restart: measurement starts again, rank stays held
    // ------------------------------------------------------------------------
    wait (drift_busy[0] && mpr[0]);
    repeat (50) @(posedge clk);
    @(negedge clk);
    freeze = 1'b1;
    repeat (3) @(negedge clk);
    entries_before = entries;
    drift_restart[0] = 1'b1;
    mpr[0] = 0;
    @(negedge clk);
    drift_restart[0] = 1'b0;
    repeat (3) @(negedge clk);
    freeze = 1'b0;
    t0 = cyc;
    while (entries == entries_before && cyc - t0 < 500) @(posedge clk);
    if (entries == entries_before) fail("measurement not restarted after drift_restart");
    if (!drift_busy[0]) fail("rank released on drift_restart");

    // ------------------------------------------------------------------------
    // drift_restart with an MPR read waiting: the restored MR3 makes the read
    // illegal, so it must be withdrawn and the measurement start from PREA
    // ------------------------------------------------------------------------
    wait (!drift_busy[0]);
    wait (drift_busy[0] && mpr[0]);
    @(negedge clk);
    freeze = 1'b1;
    while (!(m_mnt_valid && m_mnt_rank == 1'b0 && m_mnt_cmd == `SCD_CMD_RD)) @(negedge clk);
    repeat (3) @(negedge clk);
    entries_before = entries;
    drift_restart[0] = 1'b1;
    mpr[0] = 0;
    @(negedge clk);
    drift_restart[0] = 1'b0;
    repeat (2) @(negedge clk);
    if (m_mnt_valid && m_mnt_cmd == `SCD_CMD_RD) fail("MPR read still waiting after drift_restart");
    freeze = 1'b0;
    t0 = cyc;
    while (entries == entries_before && cyc - t0 < 500) @(posedge clk);
    if (entries == entries_before) fail("measurement not restarted after drift_restart with a read waiting");
    if (!drift_busy[0]) fail("rank released on drift_restart with a read waiting");

    // ------------------------------------------------------------------------
    // Hold limit: a tREFI of 800 CK stops every measurement after 400 clocks,
    // and the released rank is taken again only once maint_ok has fallen
    // ------------------------------------------------------------------------
    wait (!drift_busy[0] && !drift_busy[1]);
    reg_read(12'h708, aborts_before);
    @(negedge clk);
    cfg_tim[`SCD_TIM_REFI] = 800;
    cfg_feat[`SCD_FEAT_REF] = 1'b1;
    wait (drift_busy[0]);
    t0 = cyc;
    while (drift_busy[0] && cyc - t0 < 2000) @(posedge clk);
    if (drift_busy[0]) fail("measurement not stopped at the hold limit");
    else if (cyc - t0 < 400) fail($sformatf("measurement stopped after %0d clocks, before the hold limit", cyc - t0));
    reg_read(12'h708, value);
    if (value[15:8] == aborts_before[15:8]) fail("stop at the hold limit not counted in DRIFT_STATUS");
    entries_before = entries;
    repeat (2000) @(posedge clk);
    if (entries != entries_before || drift_busy != 0) fail("rank taken again before maint_ok fell");
    @(negedge clk);
    maint_ok = '0;
    @(negedge clk);
    maint_ok = '1;
    t0 = cyc;
    while (entries == entries_before && cyc - t0 < 500) @(posedge clk);
    if (entries == entries_before) fail("rank not taken again after maint_ok fell");
    @(negedge clk);
    cfg_feat[`SCD_FEAT_REF] = 1'b0;
    cfg_tim[`SCD_TIM_REFI] = 0;

    // ------------------------------------------------------------------------
    // Training starts during a measurement: PROBE back to 0, then the MPR
    // exit, then the release, and no other tap write
    // ------------------------------------------------------------------------
    for (int k = 0; k < 3; k++) begin
      int r;
      r = (k + 1) % 2;
      wait (drift_busy[r] && mpr[r] && (probe[r][0] >= 6 || probe[r][0] <= -6));
      @(negedge clk);
      late_zero  = 0;
      late_other = 0;
      value = probe[r][0];
      train_done = 1'b0;
      t0 = cyc;
      while (drift_busy[r] && cyc - t0 < 1000) @(posedge clk);
      if (drift_busy[r]) fail($sformatf("rank %0d not released after train_done fell", r));
      if (mpr[r]) fail($sformatf("rank %0d left in MPR mode after train_done fell", r));
      if (probe[r][0] != 0) fail($sformatf("PROBE of rank %0d left at %0d after train_done fell", r, probe[r][0]));
      if (late_zero != 1)
        fail($sformatf("%0d PROBE writes to 0 after train_done fell with PROBE at %0d, expected 1", late_zero, value));
      entries_before = entries;
      repeat (500) @(posedge clk);
      if (late_other != 0) fail($sformatf("%0d other tap writes after train_done fell", late_other));
      if (drift_busy != 0 || entries != entries_before) fail("drift took a rank while train_done was low");
      reg_read(12'h740 + 12'h40 * r + 4, value);
      if (value[7:0] != 0) fail("RDOFS copy not cleared when training started");

      // Training clears RDOFS in the PHY and finishes
      for (int l = 0; l < LANES; l++) rdofs[r][l] = 0;
      for (int l = 0; l < LANES; l++) rdofs[1-r][l] = 0;
      @(negedge clk);
      train_done = 1'b1;
    end
    $display("training start: done");

    // ------------------------------------------------------------------------
    // Training starts in the clock after drift has chosen its next PROBE
    // step: the step completes, PROBE goes back to 0, MPR mode is left and
    // the rank is released, with no other tap write
    // ------------------------------------------------------------------------
    begin
      int r;
      int step_value;
      bit found;
      bit offered_before;
      found = 0;
      r = 0;
      t0 = cyc;
      while (!found && cyc - t0 < 50000) begin
        @(negedge clk);
        r = drift_busy[1] ? 1 : 0;
        found = drift_busy[r] && mpr[r] && mrd_valid && mrd_src == `SCD_SRC_DRIFT && rd_queue.size() == 0
                && probe[r][0] >= -RANGE && probe[r][0] < RANGE && sweep_reads[r][probe[r][0]+RANGE] == SAMPLES;
      end
      if (!found) fail("no last MPR burst of a PROBE step seen");

      // Last burst in clock c, decision in c + 1, next step chosen in c + 2
      // and offered in c + 3, the clock in which train_done falls
      step_value = probe[r][0] + 1;
      repeat (2) @(negedge clk);
      offered_before = m_tap_valid;
      @(negedge clk);
      if (offered_before || !m_tap_valid || m_tap_kind != KIND_PROBE || $signed(m_tap_value) != step_value)
        fail($sformatf("PROBE step %0d of rank %0d not offered in the clock of the fall", step_value, r));
      late_zero  = 0;
      late_other = 0;
      train_done = 1'b0;
      t0 = cyc;
      while (drift_busy[r] && cyc - t0 < 1000) @(posedge clk);
      if (drift_busy[r]) fail($sformatf("rank %0d not released after a fall with a PROBE step offered", r));
      if (mpr[r]) fail($sformatf("rank %0d left in MPR mode after a fall with a PROBE step offered", r));
      repeat (500) @(posedge clk);
      if (probe[r][0] != 0) fail($sformatf("PROBE of rank %0d left at %0d after the fall", r, probe[r][0]));
      if (late_zero != 1 || late_other != 1)
        fail($sformatf("%0d PROBE writes to 0 and %0d other tap writes after the fall, expected 1 and 1",
                       late_zero, late_other));
      if (drift_busy != 0) fail("drift took a rank while train_done was low");

      for (int q = 0; q < RANKS; q++) for (int l = 0; l < LANES; l++) rdofs[q][l] = 0;
      @(negedge clk);
      train_done = 1'b1;
    end
    $display("training start on a PROBE step: done");

    // ------------------------------------------------------------------------
    // Training starts around the handshake of an RDOFS write held by the PHY,
    // which completes one clock before the fall, in the clock of the fall, or
    // one or two clocks after it. Training writes RDOFS to 0, so every copy
    // reads 0 from the fall on and matches the PHY after training.
    // ------------------------------------------------------------------------
    noise_pct = 0;
    for (int k = 0; k < 4; k++) begin
      int r;
      int lag;
      int lane;
      int moved;
      int rounds_before;
      int writes_before;
      bit moved_all;
      r   = k % 2;
      lag = k - 1;

      // Eye three taps up on every lane, so every round moves each lane up
      for (int l = 0; l < LANES; l++) eye_pos[r][l] = rdofs[r][l] + 3;

      // After one round has moved every lane to 1, the next RDOFS write is
      // held, so that it moves a lane from 1 to 2
      t0 = cyc;
      moved_all = 0;
      while (!moved_all && cyc - t0 < 100000) begin
        @(negedge clk);
        moved_all = 1;
        for (int l = 0; l < LANES; l++) if (rdofs[r][l] < 1) moved_all = 0;
      end
      if (!moved_all) fail($sformatf("RDOFS of rank %0d not moved up by one round", r));
      rounds_before = round_count[r];
      t0 = cyc;
      while (round_count[r] == rounds_before && cyc - t0 < 100000) @(posedge clk);
      @(negedge clk);
      tap_manual  = 1'b1;
      m_tap_ready = 1'b0;
      t0 = cyc;
      while (!(m_tap_valid && m_tap_kind == KIND_RDOFS) && cyc - t0 < 2000) @(negedge clk);
      if (!(m_tap_valid && m_tap_kind == KIND_RDOFS && m_tap_rank == r)) begin
        fail($sformatf("no RDOFS write of rank %0d offered after its round", r));
        lane  = 0;
        moved = 0;
      end else begin
        lane  = m_tap_lane;
        moved = $signed(m_tap_value);
        if (moved != rdofs[r][lane] + 1)
          fail($sformatf("RDOFS write of rank %0d lane %0d to %0d, expected %0d", r, lane, moved, rdofs[r][lane] + 1));
      end

      // train_done falls in clock F, and the handshake is in clock F + lag
      repeat (3) @(negedge clk);
      for (int n = -1; n <= 3; n++) begin
        @(negedge clk);
        if (n == 0) train_done = 1'b0;
        m_tap_ready = (n == lag);
      end
      repeat (20) @(posedge clk);
      if (m_tap_valid) fail($sformatf("tap write of kind %0d offered after the fall", m_tap_kind));
      if (rdofs[r][lane] != moved)
        fail($sformatf("held RDOFS write of rank %0d lane %0d not completed (lag %0d)", r, lane, lag));

      // Every copy reads 0 while training runs
      for (int q = 0; q < RANKS; q++) begin
        for (int l = 0; l < LANES; l++) begin
          reg_read(12'h740 + 12'h40 * q + 4 * l, value);
          if (rdofs_field(value) != 0)
            fail($sformatf("DRIFT_LANE rank %0d lane %0d RDOFS %0d during training, expected 0 (lag %0d)", q, l,
                           rdofs_field(value), lag));
        end
      end

      // Training writes RDOFS and PROBE to 0 and finishes
      for (int q = 0; q < RANKS; q++) begin
        for (int l = 0; l < LANES; l++) begin
          rdofs[q][l] = 0;
          probe[q][l] = 0;
        end
      end
      @(negedge clk);
      tap_manual = 1'b0;
      train_done = 1'b1;
      for (int q = 0; q < RANKS; q++) begin
        for (int l = 0; l < LANES; l++) begin
          reg_read(12'h740 + 12'h40 * q + 4 * l, value);
          if (rdofs_field(value) != rdofs[q][l])
            fail($sformatf("DRIFT_LANE rank %0d lane %0d RDOFS %0d after training, the PHY holds %0d (lag %0d)", q,
                           l, rdofs_field(value), rdofs[q][l], lag));
        end
      end

      // The next update moves the lane by one tap from the PHY value
      writes_before = rdofs_writes;
      t0 = cyc;
      while (rdofs_writes == writes_before && cyc - t0 < 100000) @(posedge clk);
      if (rdofs_writes == writes_before) fail("no RDOFS write after training");
    end
    noise_pct = 10;
    $display("training start on an RDOFS write: done");

    // ------------------------------------------------------------------------
    // Settle time of 60 clocks: the MPR exit of a full measurement and of a
    // stopped one comes at least 60 clocks after the PROBE write to 0
    // ------------------------------------------------------------------------
    @(negedge clk);
    trn_settle = 8'd60;
    checks_before = settle_checks;
    exits_before = exits;
    t0 = cyc;
    while (exits < exits_before + 2 && cyc - t0 < 100000) @(posedge clk);
    if (exits < exits_before + 2) fail("no measurement finished with a settle time of 60");
    for (int k = 0; k < 2; k++) begin
      int r;
      r = k % 2;
      wait (drift_busy[r] && mpr[r] && (probe[r][0] >= 4 || probe[r][0] <= -4));
      @(negedge clk);
      maint_abort[r] = 1'b1;
      t0 = cyc;
      while (drift_busy[r] && cyc - t0 < 1000) @(posedge clk);
      if (drift_busy[r]) fail("drift did not release the rank after maint_abort with a settle time of 60");
      if (probe[r][0] != 0) fail("PROBE not 0 after maint_abort with a settle time of 60");
      @(negedge clk);
      maint_abort[r] = 1'b0;
    end
    if (settle_checks < checks_before + 4)
      fail($sformatf("%0d MPR exits after a PROBE write to 0 with a settle time of 60, expected 4 or more",
                     settle_checks - checks_before));
    $display("settle: %0d exits checked, shortest gap %0d clocks, %0d short in the whole test",
             settle_checks, settle_min_gap, settle_short);

    // ------------------------------------------------------------------------
    // Halt during a measurement with PROBE away from 0, after the freeze as
    // the error unit places it: the waiting command is withdrawn, PROBE goes
    // back to 0, no MPR exit and no RDOFS move, and drift stays idle until
    // the restart and measures again once training has finished
    // ------------------------------------------------------------------------
    @(negedge clk);
    trn_settle = 8'd4;
    wait (drift_busy[1] && mpr[1] && probe[1][0] <= -4 && probe[1][0] >= -10);
    @(negedge clk);
    freeze = 1'b1;
    repeat (10) @(negedge clk);
    value = rdofs_writes;
    exits_before = exits;
    entries_before = entries;
    probe_zeros = 0;
    halt = 1'b1;
    t0 = cyc;
    late_request = 0;
    late_take = 0;
    repeat (2000) begin
      @(posedge clk);
      if (m_mnt_valid && cyc - t0 > 20 && late_request == 0) late_request = cyc;
      if (m_tap_valid && m_tap_ready) begin
        if (m_tap_kind == KIND_PROBE && m_tap_value == 0 && m_tap_rank == 1 && m_tap_lane == 4'hF) probe_zeros++;
        else fail($sformatf("tap write of kind %0d value %0d under the halt", m_tap_kind, $signed(m_tap_value)));
      end
      if (cyc - t0 > 200 && drift_busy != 0 && late_take == 0) late_take = cyc;
    end
    if (late_request != 0)
      fail($sformatf("drift request still offered at cycle %0d, 20 clocks after the halt", late_request));
    if (late_take != 0) fail($sformatf("drift holds a rank at cycle %0d under the halt", late_take));
    if (probe_zeros == 0) fail("PROBE not written back to 0 under the halt");
    for (int l = 0; l < LANES; l++)
      if (probe[1][l] != 0) fail($sformatf("PROBE of rank 1 lane %0d left at %0d under the halt", l, probe[1][l]));
    if (exits != exits_before) fail("MPR exit under the halt");
    if (entries != entries_before) fail("MPR entry under the halt");
    if (rdofs_writes != value) fail("RDOFS moved under the halt");

    // Restart: devices reset, training clears RDOFS and finishes
    @(negedge clk);
    halt = 1'b0;
    freeze = 1'b0;
    train_done = 1'b0;
    for (int r = 0; r < RANKS; r++) begin
      mpr[r] = 0;
      for (int l = 0; l < LANES; l++) rdofs[r][l] = 0;
    end
    repeat (300) @(posedge clk);
    if (drift_busy != 0 || entries != entries_before) fail("drift took a rank before training finished");
    @(negedge clk);
    train_done = 1'b1;
    t0 = cyc;
    while (entries == entries_before && cyc - t0 < 20000) @(posedge clk);
    if (entries == entries_before) fail("drift did not measure again after the restart");
    else if (!drift_busy[0]) fail("drift did not start again from rank 0");
    exits_before = exits;
    t0 = cyc;
    while (exits < exits_before + 2 * MEAS && cyc - t0 < 200000) @(posedge clk);
    if (exits < exits_before + 2 * MEAS) fail("drift rounds did not complete after the restart");
    $display("halt: done");

    if (errors != 0) begin
      $display("TEST tb_drift FAIL: %0d errors", errors);
    end else begin
      $display("TEST tb_drift PASS");
    end
    $finish;
  end

endmodule
