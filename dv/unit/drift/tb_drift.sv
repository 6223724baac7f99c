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
      .drift_busy     (drift_busy)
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
  int  late_taps;
  int  mr3_copy[RANKS];

  typedef struct {
    longint due;
    logic [`SCD_BURST_W-1:0] data;
    logic [`SCD_BURST_MASK_W-1:0] dbi_n;
  } burst_t;
  burst_t rd_queue[$];

  // Taps: one-tap rule checked against the reference copy
  always @(posedge clk) begin
    if (rst_n && m_tap_valid && m_tap_ready) begin
      int r;
      r = m_tap_rank;
      if (!train_done) late_taps++;
      if (m_tap_kind == KIND_PROBE) begin
        if (m_tap_lane != 4'hF) fail("PROBE write not to every lane");
        for (int l = 0; l < LANES; l++) probe[r][l] = $signed(m_tap_value);
        if ($signed(m_tap_value) != 0 && !mpr[r]) fail("PROBE moved outside MPR mode");
      end else if (m_tap_kind == KIND_RDOFS) begin
        int v;
        v = $signed(m_tap_value);
        if (m_tap_lane > 8) fail("RDOFS write to a bad lane");
        else begin
          if (v - rdofs[r][m_tap_lane] > 1 || rdofs[r][m_tap_lane] - v > 1)
            fail($sformatf("RDOFS rank %0d lane %0d moved from %0d to %0d", r, m_tap_lane,
                           rdofs[r][m_tap_lane], v));
          if (drift_busy[r]) fail("RDOFS written during a measurement");
          if ((v > rdofs[r][m_tap_lane]) != (eye_pos[r][m_tap_lane] > rdofs[r][m_tap_lane])
              && (eye_pos[r][m_tap_lane] - rdofs[r][m_tap_lane] > 1
                  || rdofs[r][m_tap_lane] - eye_pos[r][m_tap_lane] > 1))
            fail($sformatf("RDOFS rank %0d lane %0d moved away from the eye at %0d", r,
                           m_tap_lane, eye_pos[r][m_tap_lane]));
          rdofs[r][m_tap_lane] = v;
          rdofs_writes++;
        end
      end else begin
        fail($sformatf("drift wrote tap kind %0d", m_tap_kind));
      end
    end
    m_tap_ready <= ($urandom_range(3, 0) != 0);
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
            entries++;
            mpr[r] = 1;
            mpr_since[r] = cyc;
          end else begin
            exits++;
            mpr[r] = 0;
            exit_at[r] = cyc;
            if (probe[r][0] != 0 && train_done) fail("MPR mode left with PROBE not 0");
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

  // Release only after tMOD following the MPR exit
  logic [RANKS-1:0] busy_q;
  always @(posedge clk) begin
    busy_q <= drift_busy;
    for (int r = 0; r < RANKS; r++) begin
      if (busy_q[r] && !drift_busy[r]) begin
        if (mpr[r]) fail($sformatf("rank %0d released in MPR mode", r));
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
    longint t0;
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
    // Training starts during a measurement
    // ------------------------------------------------------------------------
    wait (drift_busy[1] && mpr[1]);
    repeat (100) @(posedge clk);
    @(negedge clk);
    late_taps = 0;
    train_done = 1'b0;
    for (int r = 0; r < RANKS; r++)
      for (int l = 0; l < LANES; l++) probe[r][l] = 0;
    repeat (2) @(posedge clk);
    late_taps = 0;
    repeat (500) @(posedge clk);
    if (late_taps != 0) fail("drift wrote taps after train_done fell");
    if (drift_busy != 0 || mpr[1]) fail("drift held the rank after train_done fell");
    reg_read(12'h740 + 4, value);
    if (value[7:0] != 0) fail("RDOFS copy not cleared when training started");

    if (errors != 0) begin
      $display("TEST tb_drift FAIL: %0d errors", errors);
    end else begin
      $display("TEST tb_drift PASS");
    end
    $finish;
  end

endmodule
