// ============================================================================
// tb_train.sv : scd_train unit testbench
// ============================================================================
`timescale 1ns / 1ps
`include "scd_defs.vh"

module tb_train;

  // ==========================================================================
  // Sizes and codes
  // ==========================================================================
  localparam int RANKS = 2;
  localparam int LANES = 9;
  localparam int BITS = 72;
  localparam int WATCHDOG = 3000000;

  localparam int KIND_WLVL = 0;
  localparam int KIND_GATE = 1;
  localparam int KIND_RDQ = 2;
  localparam int KIND_WDQ = 3;
  localparam int KIND_RDOFS = 4;
  localparam int KIND_PROBE = 5;

  localparam int CODE_OK = 0;
  localparam int CODE_NONE = 1;
  localparam int CODE_RAGGED = 2;
  localparam int CODE_ISLANDS = 3;
  localparam int CODE_EDGE = 4;
  localparam int CODE_NARROW = 5;

  // Register values programmed by the test
  localparam int TMOD_CK = 24;
  localparam int WAIT_MOD = (TMOD_CK + 3) / 4;
  localparam int WLMRD = 10;
  localparam int VREFDQE = 12;
  localparam int VREFDQX = 9;
  localparam int LAST_TAP = 63;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  logic [         `SCD_CFG_TIM_W-1:0]   cfg_tim;
  logic [         `SCD_CFG_DFI_W-1:0]   cfg_dfi;
  logic [          `SCD_CFG_MR_W-1:0]   cfg_mr;
  logic [            `SCD_FEAT_W-1:0]   cfg_feat;
  logic                                 init_done;
  logic                                 train_start;
  logic [                  RANKS-1:0]   maint_abort;
  logic [                  RANKS-1:0]   train_restart;
  logic [                  RANKS-1:0]   ref_hold;
  logic                                 queues_empty;
  logic                                 drift_busy;
  logic                                 drift_tap_valid;
  logic                                 halt;
  logic [            `SCD_PHASES-1:0]   slot_valid;
  logic [`SCD_PHASES*`SCD_CMD_W-1:0]    slot_cmd;
  logic [            `SCD_PHASES-1:0]   slot_rank;
  logic [`SCD_PHASES*`SCD_SRC_W-1:0]    slot_src;
  logic [`SCD_PHASES*`SCD_TAG_W-1:0]    slot_tag;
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
  logic [            `SCD_BURST_W-1:0]  trn_wdata;
  logic [          `SCD_DQ_BYTES-1:0]   trn_pda_mask;
  logic                                 m_tap_valid;
  logic                                 m_tap_ready;
  logic                                 m_tap_rank;
  logic [                        3:0]   m_tap_lane;
  logic [                        3:0]   m_tap_bit;
  logic [                        2:0]   m_tap_kind;
  logic [                        7:0]   m_tap_value;
  logic                                 m_cap_req;
  logic                                 m_cap_rank;
  logic [                        2:0]   m_cap_kind;
  logic                                 m_cap_valid;
  logic [              `SCD_DQ_W-1:0]   m_cap_dq;
  logic [          `SCD_DQ_BYTES-1:0]   m_cap_dqs;
  logic                                 trn_reg_wr;
  logic [        `SCD_APB_ADDR_W-1:0]   xreg_addr;
  logic [                       31:0]   xreg_wdata;
  logic [                       31:0]   trn_reg_rdata;
  logic                                 trn_reg_hit;
  logic                                 train_done;
  logic                                 train_busy;
  logic [                  RANKS-1:0]   train_hold;
  logic                                 int_train_fail;
  logic [                        7:0]   trn_settle;

  scd_train #(
      .RANKS(RANKS)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_tim       (cfg_tim),
      .cfg_dfi       (cfg_dfi),
      .cfg_mr        (cfg_mr),
      .cfg_feat      (cfg_feat),
      .init_done     (init_done),
      .train_start   (train_start),
      .maint_abort   (maint_abort),
      .train_restart (train_restart),
      .ref_hold      (ref_hold),
      .queues_empty  (queues_empty),
      .drift_busy    (drift_busy),
      .drift_tap_valid(drift_tap_valid),
      .halt          (halt),
      .slot_valid    (slot_valid),
      .slot_cmd      (slot_cmd),
      .slot_rank     (slot_rank),
      .slot_src      (slot_src),
      .slot_tag      (slot_tag),
      .mrd_valid     (mrd_valid),
      .mrd_src       (mrd_src),
      .mrd_data      (mrd_data),
      .mrd_dbi_n     (mrd_dbi_n),
      .m_mnt_valid   (m_mnt_valid),
      .m_mnt_cmd     (m_mnt_cmd),
      .m_mnt_rank    (m_mnt_rank),
      .m_mnt_bg      (m_mnt_bg),
      .m_mnt_ba      (m_mnt_ba),
      .m_mnt_addr    (m_mnt_addr),
      .m_mnt_tag     (m_mnt_tag),
      .m_mnt_ready   (m_mnt_ready),
      .trn_wdata     (trn_wdata),
      .trn_pda_mask  (trn_pda_mask),
      .m_tap_valid   (m_tap_valid),
      .m_tap_ready   (m_tap_ready),
      .m_tap_rank    (m_tap_rank),
      .m_tap_lane    (m_tap_lane),
      .m_tap_bit     (m_tap_bit),
      .m_tap_kind    (m_tap_kind),
      .m_tap_value   (m_tap_value),
      .m_cap_req     (m_cap_req),
      .m_cap_rank    (m_cap_rank),
      .m_cap_kind    (m_cap_kind),
      .m_cap_valid   (m_cap_valid),
      .m_cap_dq      (m_cap_dq),
      .m_cap_dqs     (m_cap_dqs),
      .trn_reg_wr    (trn_reg_wr),
      .xreg_addr     (xreg_addr),
      .xreg_wdata    (xreg_wdata),
      .trn_reg_rdata (trn_reg_rdata),
      .trn_reg_hit   (trn_reg_hit),
      .train_done    (train_done),
      .train_busy    (train_busy),
      .train_hold    (train_hold),
      .int_train_fail(int_train_fail),
      .trn_settle    (trn_settle)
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
    $display("TEST tb_train FAIL: watchdog expired");
    $fatal(1);
  end

  always @(posedge clk) cyc <= cyc + 1;

  // ==========================================================================
  // Planted eyes and model settings
  // ==========================================================================
  // A tap passes when it lies in [lo, hi]; a second island [lo2, hi2] is
  // used when hi2 >= lo2, and ragged marks single passing taps at lo-2 and
  // hi+2.
  typedef struct {
    int lo;
    int hi;
    int lo2;
    int hi2;
    bit ragged;
  } eye_t;

  eye_t   wlvl_eye [RANKS][LANES];  // CK high run
  eye_t   gate_eye [RANKS][LANES];
  eye_t   rdq_eye  [RANKS][BITS];
  eye_t   wdq_eye  [RANKS][LANES];
  eye_t   vref_eye [RANKS][LANES];
  int     noise_pct = 10;
  bit     quiet_lane[LANES];  // no noise on these lanes
  int     force_fail_first[LANES];  // samples forced to fail at each tap

  function automatic bit in_eye(input eye_t e, input int t);
    if (t >= e.lo && t <= e.hi) return 1;
    if (e.hi2 >= e.lo2 && t >= e.lo2 && t <= e.hi2) return 1;
    if (e.ragged && (t == e.lo - 2 || t == e.hi + 2)) return 1;
    return 0;
  endfunction

  function automatic eye_t eye_of(input int lo, input int hi);
    eye_t e;
    e.lo = lo;
    e.hi = hi;
    e.lo2 = 1;
    e.hi2 = 0;
    e.ragged = 0;
    return e;
  endfunction

  function automatic bit noisy(input int lane);
    if (quiet_lane[lane]) return 0;
    return ($urandom_range(99, 0) < noise_pct);
  endfunction

  // ==========================================================================
  // PHY stand-in: delay taps
  // ==========================================================================
  int tap_wlvl [RANKS][LANES];
  int tap_gate [RANKS][LANES];
  int tap_rdq  [RANKS][BITS];
  int tap_wdq  [RANKS][LANES];
  int tap_rdofs[RANKS][LANES];
  int tap_probe[RANKS][LANES];
  int gate_sweeps[RANKS];
  int tap_writes;

  always @(posedge clk) begin
    if (m_tap_valid && m_tap_ready) begin
      tap_writes++;
      for (int l = 0; l < LANES; l++) begin
        if (m_tap_lane != 4'hF && m_tap_lane != l) continue;
        case (m_tap_kind)
          KIND_WLVL: tap_wlvl[m_tap_rank][l] = m_tap_value;
          KIND_GATE: tap_gate[m_tap_rank][l] = m_tap_value;
          KIND_WDQ:  tap_wdq[m_tap_rank][l] = m_tap_value;
          KIND_RDOFS: tap_rdofs[m_tap_rank][l] = $signed(m_tap_value);
          KIND_PROBE: tap_probe[m_tap_rank][l] = $signed(m_tap_value);
          KIND_RDQ: begin
            for (int i = 0; i < 8; i++) begin
              if (m_tap_bit == 4'hF || m_tap_bit == i) tap_rdq[m_tap_rank][l*8+i] = m_tap_value;
            end
          end
          default: fail($sformatf("tap write of reserved kind %0d", m_tap_kind));
        endcase
      end
      if (m_tap_kind == KIND_GATE && m_tap_lane == 4'hF && m_tap_value == 0)
        gate_sweeps[m_tap_rank]++;
      if (m_tap_lane > 8 && m_tap_lane != 4'hF) fail("tap write to lane above 8");
    end
    m_tap_ready <= ($urandom_range(3, 0) != 0);
  end

  // ==========================================================================
  // Device stand-in: modes, waits, data
  // ==========================================================================
  typedef struct {
    bit wlvl;
    bit mpr;
    bit pda;
    bit vref_train;
    bit open;
    int vref[LANES];
    int vref_now[LANES];
    bit stored_ok[LANES];
    longint last_mrs;
    int gap;
    int samples_at_tap;
  } dev_t;

  dev_t dev[RANKS];
  int   mr_copy[RANKS][7];
  bit [7:0] mpr_pattern = 8'h55;
  bit [31:0] wpat = 32'h3CC3_AA55;
  bit   freeze;
  int   mrs_count;
  int   mpr_exits;
  int   wr_count;
  int   rd_count;

  // Read return queue, in order
  typedef struct {
    longint due;
    logic [`SCD_BURST_W-1:0] data;
    logic [`SCD_BURST_MASK_W-1:0] dbi_n;
  } burst_t;
  burst_t rd_queue[$];
  longint last_due = 0;

  function automatic void check_gap(input int r, input string what);
    if (dev[r].gap > 0 && (cyc - dev[r].last_mrs) < dev[r].gap)
      fail($sformatf("%s on rank %0d %0d clocks after an MRS that needs %0d", what, r,
                     cyc - dev[r].last_mrs, dev[r].gap));
    dev[r].gap = 0;
  endfunction

  function automatic void check_copy(input int r, input int mr, input int opcode);
    int keep;
    case (mr)
      1: keep = 18'h3FF7F;
      3: keep = 18'h3FFFF & ~18'h1817;
      6: keep = 18'h3FF7F & ~18'h3F;
      default: keep = 18'h3FFFF;
    endcase
    if ((opcode & keep) != (mr_copy[r][mr] & keep))
      fail($sformatf("MR%0d opcode %05x changes bits outside the training bits of %05x", mr,
                     opcode, mr_copy[r][mr]));
  endfunction

  // Burst of one read: MPR pattern per bit or the stored write pattern
  function automatic burst_t read_burst(input int r);
    burst_t b;
    bit good;
    int eff;
    for (int l = 0; l < LANES; l++) begin
      bit lane_flip;
      lane_flip = noisy(l);
      for (int i = 0; i < 8; i++) begin
        if (dev[r].mpr) begin
          eff  = tap_rdq[r][l*8+i] + tap_rdofs[r][l] + tap_probe[r][l];
          good = in_eye(rdq_eye[r][l*8+i], eff);
          if (dev[r].samples_at_tap < force_fail_first[l]) good = 0;
        end else begin
          good = dev[r].stored_ok[l];
        end
        if (dev[r].mpr ? noisy(l) : lane_flip) good = !good;
        for (int beat = 0; beat < 8; beat++) begin
          bit expect_bit;
          expect_bit = dev[r].mpr ? mpr_pattern[7-beat] : wpat[(beat%4)*8+i];
          b.data[beat*72+l*8+i] = good ? expect_bit : !expect_bit;
        end
      end
    end
    // Random DBI inversion of whole bytes
    for (int beat = 0; beat < 8; beat++) begin
      for (int l = 0; l < LANES; l++) begin
        b.dbi_n[beat*9+l] = ($urandom_range(3, 0) != 0);
        if (!b.dbi_n[beat*9+l]) b.data[beat*72+l*8+:8] = ~b.data[beat*72+l*8+:8];
      end
    end
    return b;
  endfunction

  // Maintenance port: accept, check and answer
  logic [3:0] pend_cmd;
  bit         pend_valid;
  bit         pend_rank;

  always @(posedge clk) begin
    slot_valid <= '0;
    slot_cmd   <= '0;
    slot_rank  <= '0;
    slot_src   <= '0;
    slot_tag   <= '0;
    if (rst_n && m_mnt_valid && m_mnt_ready) begin
      int r;
      int mr;
      int op;
      r  = m_mnt_rank;
      mr = {m_mnt_bg[0], m_mnt_ba};
      op = m_mnt_addr;
      slot_valid[1] <= 1'b1;
      slot_cmd[4+:4] <= m_mnt_cmd;
      slot_rank[1] <= m_mnt_rank;
      slot_src[3+:3] <= `SCD_SRC_TRAIN;
      slot_tag[7+:7] <= m_mnt_tag;
      if (!train_busy) fail("maintenance command while train_busy is low");
      if (r >= 1 && !cfg_feat[`SCD_FEAT_TWO_RANKS]) fail("command to an absent rank");
      case (m_mnt_cmd)
        `SCD_CMD_PREA: begin
          check_gap(r, "PREA");
          if (dev[r].mpr || dev[r].wlvl) fail("PREA in MPR or write leveling mode");
          dev[r].open = 0;
        end
        `SCD_CMD_ACT: begin
          check_gap(r, "ACT");
          if (dev[r].open) fail("ACT to an open bank");
          if (dev[r].mpr || dev[r].wlvl) fail("ACT in MPR or write leveling mode");
          dev[r].open = 1;
        end
        `SCD_CMD_WR: begin
          check_gap(r, "WR");
          wr_count++;
          if (!dev[r].open) fail("WR to a closed bank");
          if (dev[r].mpr || dev[r].wlvl) fail("WR in MPR or write leveling mode");
          for (int beat = 0; beat < 8; beat++)
            for (int l = 0; l < LANES; l++)
              if (trn_wdata[beat*72+l*8+:8] !== wpat[(beat%4)*8+:8])
                fail($sformatf("training write beat %0d lane %0d is %02x", beat, l,
                               trn_wdata[beat*72+l*8+:8]));
          for (int l = 0; l < LANES; l++) begin
            int v;
            v = dev[r].vref_train ? dev[r].vref_now[l] : dev[r].vref[l];
            dev[r].stored_ok[l] = in_eye(wdq_eye[r][l], tap_wdq[r][l]) && in_eye(vref_eye[r][l], v);
          end
        end
        `SCD_CMD_RD: begin
          burst_t b;
          check_gap(r, "RD");
          rd_count++;
          if (!dev[r].mpr && !dev[r].open) fail("RD to a closed bank outside MPR mode");
          if (dev[r].mpr && (m_mnt_ba != 0 || m_mnt_bg != 0)) fail("MPR read of a location other than 0");
          b = read_burst(r);
          dev[r].samples_at_tap++;
          b.due = (cyc + 9 + $urandom_range(3, 0) > last_due + 1) ? cyc + 9 + $urandom_range(3, 0)
                                                                  : last_due + 1;
          last_due = b.due;
          rd_queue.push_back(b);
        end
        `SCD_CMD_MRS: begin
          mrs_count++;
          if (dev[r].open) fail("MRS to an open bank");
          check_gap(r, "MRS");
          check_copy(r, mr, op);
          dev[r].last_mrs = cyc;
          dev[r].gap = WAIT_MOD;
          if (m_mnt_tag[`SCD_TAG_PDA]) begin
            if (!dev[r].pda) fail("PDA MRS while PDA mode is off");
            for (int l = 0; l < LANES; l++) begin
              if (!trn_pda_mask[l]) continue;
              if (mr == 6) begin
                dev[r].vref_train = op[7];
                dev[r].vref[l] = op[5:0];
                dev[r].gap = op[7] ? VREFDQE : VREFDQX;
              end
            end
            if (mr == 3) begin
              if (trn_pda_mask != 9'h1FF) fail("PDA exit not sent to every device");
              dev[r].pda = op[4];
            end
          end else begin
            case (mr)
              1: begin
                dev[r].wlvl = op[7];
                if (op[7]) dev[r].gap = (WLMRD > WAIT_MOD) ? WLMRD : WAIT_MOD;
              end
              3: begin
                if (dev[r].mpr && !op[2]) mpr_exits++;
                dev[r].mpr = op[2];
                dev[r].pda = op[4];
                if (op[2] && (op[1:0] != 0 || op[12:11] != 0)) fail("MPR entry not page 0 serial");
              end
              6: begin
                dev[r].vref_train = op[7];
                for (int l = 0; l < LANES; l++) begin
                  dev[r].vref_now[l] = op[5:0];
                  if (!op[7]) dev[r].vref[l] = op[5:0];
                end
                dev[r].gap = op[7] ? VREFDQE : VREFDQX;
              end
              default: fail($sformatf("MRS to MR%0d", mr));
            endcase
          end
        end
        default: fail($sformatf("unexpected command %0d", m_mnt_cmd));
      endcase
    end
    m_mnt_ready <= ($urandom_range(9, 0) < 7) && !freeze;
  end

  // ==========================================================================
  // MR6 order of the VREF step
  // ==========================================================================
  // The VREF step enters VREFDQ training with MR6 A7 set and leaves it with
  // MR6 A7 set and then clear, so an MR6 with A7 clear to a rank must follow
  // one with A7 set. PDA MR6s are left to the stand-in above.
  bit vref_mode_entered[RANKS];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < RANKS; r++) vref_mode_entered[r] = 0;
    end else if (m_mnt_valid && m_mnt_ready && (m_mnt_cmd == `SCD_CMD_MRS) &&
                 !m_mnt_tag[`SCD_TAG_PDA] && ({m_mnt_bg[0], m_mnt_ba} == 6)) begin
      if (!m_mnt_addr[7] && !vref_mode_entered[m_mnt_rank])
        fail($sformatf("MR6 %05x with A7 clear to rank %0d outside VREFDQ training", m_mnt_addr,
                       m_mnt_rank));
      vref_mode_entered[m_mnt_rank] = m_mnt_addr[7];
    end
  end

  // Reset the per-tap sample count at each RDQ tap write
  always @(posedge clk) begin
    if (m_tap_valid && m_tap_ready && m_tap_kind == KIND_RDQ) dev[m_tap_rank].samples_at_tap = 0;
  end

  // Read bursts back on the maintenance read port, with stray drift bursts
  always @(posedge clk) begin
    mrd_valid <= 1'b0;
    mrd_src   <= `SCD_SRC_DRIFT;
    if (rd_queue.size() > 0 && rd_queue[0].due <= cyc) begin
      burst_t b;
      b = rd_queue.pop_front();
      mrd_valid <= 1'b1;
      mrd_src   <= `SCD_SRC_TRAIN;
      mrd_data  <= b.data;
      mrd_dbi_n <= b.dbi_n;
    end else if ($urandom_range(199, 0) == 0) begin
      mrd_valid <= 1'b1;
      mrd_data  <= {`SCD_BURST_W{1'b1}};
      mrd_dbi_n <= {`SCD_BURST_MASK_W{1'b1}};
    end
  end

  // Capture port
  int     cap_delay;
  bit     cap_open;
  logic [2:0] cap_kind_q;
  bit     cap_rank_q;
  bit     slot_rd_q;

  always @(posedge clk) begin
    m_cap_valid <= 1'b0;
    slot_rd_q <= slot_valid[1] && slot_cmd[4+:4] == `SCD_CMD_RD;
    if (rst_n && m_cap_req) begin
      if (cap_open) fail("capture request while one is open");
      check_gap(m_cap_rank, "capture");
      cap_open   = 1;
      cap_delay  = $urandom_range(6, 2);
      cap_kind_q = m_cap_kind;
      cap_rank_q = m_cap_rank;
      if (m_cap_kind == 0 && !dev[m_cap_rank].wlvl) fail("WLVL capture outside write leveling");
      if (m_cap_kind == 1 && !(slot_valid[1] && slot_cmd[4+:4] == `SCD_CMD_RD) && !slot_rd_q)
        fail("GATE capture not after a training RD");
      if (m_cap_kind == 1 && !dev[m_cap_rank].mpr) fail("GATE capture outside MPR mode");
    end else if (cap_open) begin
      cap_delay--;
      if (cap_delay == 0) begin
        cap_open = 0;
        m_cap_valid <= 1'b1;
        m_cap_dq  <= '0;
        m_cap_dqs <= '0;
        for (int l = 0; l < LANES; l++) begin
          bit s;
          if (cap_kind_q == 0) s = in_eye(wlvl_eye[cap_rank_q][l], tap_wlvl[cap_rank_q][l]);
          else s = in_eye(gate_eye[cap_rank_q][l], tap_gate[cap_rank_q][l]);
          if (noisy(l)) s = !s;
          if (cap_kind_q == 0) m_cap_dq[l*8] <= s;
          else m_cap_dqs[l] <= s;
        end
      end
    end
  end

  // ==========================================================================
  // Register access and interrupt count
  // ==========================================================================
  int int_count;

  always @(posedge clk) if (int_train_fail) int_count++;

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
    if (!trn_reg_hit) fail($sformatf("register %03x not hit", addr));
    data = trn_reg_rdata;
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================
  function automatic void plant_random();
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        int c;
        int h;
        c = $urandom_range(24, 16);
        wlvl_eye[r][l] = eye_of(c, c + 23);
        c = $urandom_range(46, 16);
        h = $urandom_range(10, 6);
        gate_eye[r][l] = eye_of(c - h, c + h);
        c = $urandom_range(46, 16);
        h = $urandom_range(10, 6);
        wdq_eye[r][l] = eye_of(c - h, c + h);
        c = $urandom_range(28, 20);
        h = $urandom_range(8, 5);
        vref_eye[r][l] = eye_of(c - h, c + h);
        quiet_lane[l] = 0;
        force_fail_first[l] = 0;
        for (int i = 0; i < 8; i++) begin
          c = $urandom_range(46, 16);
          h = $urandom_range(10, 6);
          rdq_eye[r][l*8+i] = eye_of(c - h, c + h);
        end
      end
    end
  endfunction

  // Device modes after a DRAM reset; the PHY taps are kept
  function automatic void reset_devices();
    for (int r = 0; r < RANKS; r++) begin
      dev[r].wlvl = 0;
      dev[r].mpr = 0;
      dev[r].pda = 0;
      dev[r].vref_train = 0;
      dev[r].open = 0;
      dev[r].gap = 0;
      for (int l = 0; l < LANES; l++) begin
        dev[r].vref[l] = mr_copy[r][6] & 6'h3F;
        dev[r].vref_now[l] = dev[r].vref[l];
      end
    end
  endfunction

  function automatic void reset_model();
    reset_devices();
    for (int r = 0; r < RANKS; r++) begin
      dev[r].samples_at_tap = 0;
      for (int l = 0; l < LANES; l++) begin
        dev[r].stored_ok[l] = 0;
        tap_wlvl[r][l] = 0;
        tap_gate[r][l] = 0;
        tap_wdq[r][l] = 0;
        tap_rdofs[r][l] = 7;
        tap_probe[r][l] = -3;
      end
      for (int i = 0; i < BITS; i++) tap_rdq[r][i] = 0;
      gate_sweeps[r] = 0;
    end
  endfunction

  task automatic wait_done(input int limit);
    int n;
    n = 0;
    while (!(train_done && !train_busy) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit) fail("training did not finish");
  endtask

  task automatic start_training();
    @(negedge clk);
    train_start = 1'b1;
    @(negedge clk);
    train_start = 1'b0;
    repeat (3) @(posedge clk);
    if (!train_busy) fail("train_start did not start training");
    if (train_done) fail("train_done stayed high during training");
  endtask

  // ==========================================================================
  // Starts with no work
  // ==========================================================================
  int step_taps;

  always @(posedge clk) if (rst_n && m_tap_valid && m_tap_ready && m_tap_kind < KIND_RDOFS) step_taps++;

  // RDOFS as drift leaves it, with PROBE back at 0
  function automatic void move_rdofs();
    for (int r = 0; r < RANKS; r++) begin
      for (int l = 0; l < LANES; l++) begin
        case (l % 3)
          0: tap_rdofs[r][l] = 0;
          1: tap_rdofs[r][l] = $urandom_range(6, 1);
          default: tap_rdofs[r][l] = -int'($urandom_range(6, 1));
        endcase
        tap_probe[r][l] = 0;
      end
    end
  endfunction

  function automatic void check_cleared(input string what);
    int ranks;
    ranks = cfg_feat[`SCD_FEAT_TWO_RANKS] ? 2 : 1;
    for (int r = 0; r < ranks; r++)
      for (int l = 0; l < LANES; l++)
        if (tap_rdofs[r][l] != 0 || tap_probe[r][l] != 0)
          fail($sformatf("%s: rank %0d lane %0d RDOFS %0d and PROBE %0d at the PHY with train_done set, expected 0",
                         what, r, l, tap_rdofs[r][l], tap_probe[r][l]));
  endfunction

  // With traffic set, the start finds lines queued and drift holding rank 0
  // in a measurement, and the test plays drift writing PROBE back to 0 before
  // the release.
  task automatic start_no_work(input int ctrl, input bit traffic, input string what);
    int mrs_before;
    int taps_before;
    int busy_taps;
    reg_write(12'h400, ctrl);
    move_rdofs();
    mrs_before  = mrs_count;
    taps_before = step_taps;
    if (traffic) begin
      for (int l = 0; l < LANES; l++) tap_probe[0][l] = 4;
      queues_empty = 1'b0;
      drift_busy   = 1'b1;
    end
    @(negedge clk);
    train_start = 1'b1;
    @(negedge clk);
    train_start = 1'b0;
    if (traffic) begin
      busy_taps = tap_writes;
      repeat (50) begin
        @(posedge clk);
        if (train_done) begin
          fail($sformatf("%s: train_done set while lines were queued and drift held rank 0", what));
          break;
        end
      end
      if (tap_writes != busy_taps) fail($sformatf("%s: tap write while drift held rank 0", what));
      @(negedge clk);
      for (int l = 0; l < LANES; l++) tap_probe[0][l] = 0;
      queues_empty = 1'b1;
      drift_busy   = 1'b0;
    end
    wait_done(2000);
    check_cleared(what);
    if (mrs_count != mrs_before || step_taps != taps_before) fail($sformatf("%s: a step ran", what));
  endtask

  // Accuracy of every lane and bit against the planted eyes
  task automatic check_accuracy(input int ranks, output int lanes_total, output int lanes_far);
    int d;
    int reg_value;
    lanes_total = 0;
    lanes_far = 0;
    for (int r = 0; r < ranks; r++) begin
      if (tap_rdofs[r][0] != 0 || tap_probe[r][0] != 0) fail("RDOFS or PROBE not cleared");
      for (int l = 0; l < LANES; l++) begin
        d = tap_wlvl[r][l] - wlvl_eye[r][l].lo;
        lanes_total++;
        if (d > 2 || d < -2) begin
          lanes_far++;
          $display("MISS rank %0d lane %0d WLVL %0d, edge %0d", r, l, tap_wlvl[r][l], wlvl_eye[r][l].lo);
        end
        d = tap_gate[r][l] - (gate_eye[r][l].lo + gate_eye[r][l].hi) / 2;
        lanes_total++;
        if (d > 2 || d < -2) begin
          lanes_far++;
          $display("MISS rank %0d lane %0d GATE %0d", r, l, tap_gate[r][l]);
        end
        d = tap_wdq[r][l] - (wdq_eye[r][l].lo + wdq_eye[r][l].hi) / 2;
        lanes_total++;
        if (d > 2 || d < -2) begin
          lanes_far++;
          $display("MISS rank %0d lane %0d WDQ %0d", r, l, tap_wdq[r][l]);
        end
        d = dev[r].vref[l] - (vref_eye[r][l].lo + vref_eye[r][l].hi) / 2;
        if (d > 1 || d < -1) begin
          fail($sformatf("rank %0d device %0d VREFDQ %0d, eye centre %0d", r, l, dev[r].vref[l],
                         (vref_eye[r][l].lo + vref_eye[r][l].hi) / 2));
        end
        reg_read(12'h500 + 12'h40 * r + 4 * l, reg_value);
        if (reg_value[7:0] != tap_wlvl[r][l] || reg_value[15:8] != tap_gate[r][l]
            || reg_value[23:16] != tap_wdq[r][l] || reg_value[29:24] != dev[r].vref[l])
          fail($sformatf("TRN_LANE rank %0d lane %0d %08x differs from the PHY and device", r, l,
                         reg_value));
        for (int i = 0; i < 8; i++) begin
          d = tap_rdq[r][l*8+i] - (rdq_eye[r][l*8+i].lo + rdq_eye[r][l*8+i].hi) / 2;
          lanes_total++;
          if (d > 2 || d < -2) begin
            lanes_far++;
            $display("MISS rank %0d bit %0d RDQ %0d", r, l * 8 + i, tap_rdq[r][l*8+i]);
          end
        end
      end
    end
  endtask

  // maint_abort while a step runs: the mode is left and entered again
  int abort_seen_exit;
  int pda_restarts;
  int mpr_restarts;

  function automatic bit in_training_mode(input int r);
    return dev[r].mpr || dev[r].wlvl || dev[r].vref_train || dev[r].pda;
  endfunction

  task automatic abort_during_training(input int delay, input int hold);
    int n;
    repeat (delay) @(posedge clk);
    wait (in_training_mode(0));
    maint_abort[0] = 1'b1;
    n = 0;
    while (in_training_mode(0) && n < hold) begin
      @(posedge clk);
      n++;
    end
    if (in_training_mode(0)) fail("rank 0 still in a training mode after maint_abort");
    // the refresh unit takes the rank once training has left its mode
    n = 0;
    while (train_hold[0] && n < hold) begin
      @(posedge clk);
      n++;
    end
    if (train_hold[0]) fail("training still holds rank 0 while it waits out maint_abort");
    repeat (hold) begin
      @(posedge clk);
      if (in_training_mode(0)) fail("rank 0 entered a training mode while maint_abort is high");
      if (train_hold[0]) fail("training took rank 0 back while maint_abort is high");
    end
    abort_seen_exit++;
    maint_abort[0] = 1'b0;
    repeat (4) @(posedge clk);
    if (!train_hold[0]) fail("training did not take rank 0 back after maint_abort fell");
  endtask

  // ==========================================================================
  // Halt monitor
  // ==========================================================================
  // The GATE sweep point at which the test halts, the tap writes under the
  // halt, and the first tap writes and MRS after the restart
  localparam int HALT_POINT = 20;

  bit     gate_watch;
  bit     gate_point_hit;
  int     halt_taps;
  bit     restart_watch;
  int     restart_clears;
  int     restart_kind = -1;
  int     restart_rank = -1;
  int     restart_mr = -1;
  bit     restart_a7;

  // The VREF step is halted at a write centering point or a VREFDQ point,
  // and every tap write from the halt to the restart is counted.
  localparam int HALT_WDQ = 30;
  localparam int HALT_VREF = 30;

  bit     wdq_watch;
  bit     wdq_point_hit;
  bit     vref_halted;
  int     vref_halt_taps;
  int     vref_halt_others;

  // Runs started, counted by their RDOFS clear of rank 0
  bit     start_watch;
  int     run_starts;

  // Write centering sweeps of rank 0 and the VREFDQ code under each WDQ tap
  int     wdq_sweeps;
  int     wdq_code;
  bit     pause_watch;
  bit     pause_code_seen;
  int     pause_code;

  always @(posedge clk) begin
    if (rst_n && m_tap_valid && m_tap_ready) begin
      if (gate_watch && m_tap_kind == KIND_GATE && m_tap_lane == 4'hF && m_tap_rank == 0
          && m_tap_value == HALT_POINT)
        gate_point_hit = 1;
      if (wdq_watch && m_tap_kind == KIND_WDQ && m_tap_lane == 4'hF && m_tap_rank == 0
          && m_tap_value == HALT_WDQ && dev[0].vref_train)
        wdq_point_hit = 1;
      if (halt && !vref_halted) begin
        halt_taps++;
        if (m_tap_kind != KIND_GATE || m_tap_rank != 0)
          fail($sformatf("tap write of kind %0d to rank %0d under the halt of the GATE step",
                         m_tap_kind, m_tap_rank));
      end
      if (vref_halted) begin
        if (m_tap_kind == KIND_WDQ && m_tap_rank == 0) vref_halt_taps++;
        else vref_halt_others++;
      end
      if (restart_watch && restart_kind < 0) begin
        if (m_tap_kind == KIND_RDOFS || m_tap_kind == KIND_PROBE) begin
          restart_clears++;
          if (m_tap_value != 0) fail("RDOFS or PROBE written to a value other than 0 after the restart");
        end else begin
          restart_kind = m_tap_kind;
          restart_rank = m_tap_rank;
        end
      end
    end
    if (rst_n && m_tap_valid && m_tap_ready && m_tap_kind == KIND_WDQ && m_tap_rank == 0
        && m_tap_lane == 4'hF && dev[0].vref_train) begin
      if (m_tap_value == 0) wdq_sweeps++;
      if (pause_watch && !pause_code_seen) begin
        pause_code_seen = 1;
        pause_code = dev[0].vref_now[0];
      end
      wdq_code = dev[0].vref_now[0];
    end
    if (rst_n && start_watch && m_tap_valid && m_tap_ready && m_tap_kind == KIND_RDOFS
        && m_tap_rank == 0)
      run_starts++;
    if (rst_n && restart_watch && restart_mr < 0 && m_mnt_valid && m_mnt_ready
        && m_mnt_cmd == `SCD_CMD_MRS) begin
      restart_mr = {m_mnt_bg[0], m_mnt_ba};
      restart_a7 = m_mnt_addr[7];
    end
  end

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int value;
    int total;
    int far;
    int code;
    int fail_before;
    int int_before;
    longint halt_at;
    longint late_request;
    longint done_seen;
    longint busy_fell;
    longint busy_seen;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    cfg_tim = '0;
    cfg_tim[`SCD_TIM_MOD] = TMOD_CK;
    cfg_dfi = '0;
    cfg_mr = '0;
    for (int r = 0; r < RANKS; r++) begin
      mr_copy[r][0] = 18'h00A40 + r;
      mr_copy[r][1] = 18'h00101;
      mr_copy[r][2] = 18'h00028;
      mr_copy[r][3] = 18'h00600 + r * 18'h200;
      mr_copy[r][4] = 18'h00800;
      mr_copy[r][5] = 18'h00400;
      mr_copy[r][6] = 18'h00800 | 18'h40 | 18'h18;
      for (int i = 0; i < 7; i++) cfg_mr[(r*7+i)*32+:18] = mr_copy[r][i];
    end
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_TWO_RANKS] = 1'b1;
    init_done = 1'b0;
    train_start = 1'b0;
    maint_abort = '0;
    train_restart = '0;
    ref_hold = '0;
    queues_empty = 1'b1;
    drift_busy = 1'b0;
    drift_tap_valid = 1'b0;
    halt = 1'b0;
    trn_reg_wr = 1'b0;
    xreg_addr = '0;
    xreg_wdata = '0;
    m_cap_valid = 1'b0;
    m_cap_dq = '0;
    m_cap_dqs = '0;
    mrd_valid = 1'b0;
    mrd_src = '0;
    mrd_data = '0;
    mrd_dbi_n = '1;
    reset_model();
    plant_random();

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // ------------------------------------------------------------------------
    // Disabled by reset: RDOFS and PROBE cleared, no step
    // ------------------------------------------------------------------------
    repeat (5) @(posedge clk);
    if (train_done) fail("train_done before init_done");
    @(negedge clk);
    init_done = 1'b1;
    wait_done(2000);
    check_cleared("boot training with TRN_CTRL 0");
    if (mrs_count != 0 || step_taps != 0) fail("disabled training ran a step");
    reg_read(12'h404, value);
    if (value != 32'h023F_043F) fail($sformatf("TRN_CFG0 reset %08x", value));
    reg_read(12'h400, value);
    if (value != 0) fail($sformatf("TRN_CTRL reset %08x", value));
    $display("disabled: done");

    // ------------------------------------------------------------------------
    // Starts with no rank or no step enabled, with RDOFS left moved by drift:
    // the start waits like a run, RDOFS and PROBE are cleared, and no step
    // runs. Last, a re-initialization with training disabled.
    // ------------------------------------------------------------------------
    start_no_work(32'h3C, 0, "TRAIN_START with RANK_EN 0");
    start_no_work(32'h03, 1, "TRAIN_START with STEP_EN 0 under traffic");
    cfg_feat[`SCD_FEAT_TWO_RANKS] = 1'b0;
    start_no_work(32'h3E, 0, "TRAIN_START with only the absent rank 1 enabled");
    cfg_feat[`SCD_FEAT_TWO_RANKS] = 1'b1;

    reg_write(12'h400, 32'h0);
    move_rdofs();
    total = mrs_count;
    far = step_taps;
    @(negedge clk);
    init_done = 1'b0;
    repeat (20) @(posedge clk);
    @(negedge clk);
    init_done = 1'b1;
    wait_done(2000);
    check_cleared("re-initialization with TRN_CTRL 0");
    if (mrs_count != total || step_taps != far) fail("re-initialization with TRN_CTRL 0 ran a step");
    $display("start with no work: done");

    // ------------------------------------------------------------------------
    // Both ranks, random eyes, 10 % noise, refresh pause and a restart
    // ------------------------------------------------------------------------
    reg_write(12'h410, (VREFDQX << 16) | (VREFDQE << 8) | WLMRD);
    reg_write(12'h400, 32'h3F);
    start_training();
    fork
      abort_during_training(4000, 300);
      begin
        // Restart rank 0 in the middle of a step, as the error unit would
        repeat (9000) @(posedge clk);
        wait (dev[0].mpr || dev[0].wlvl || dev[0].vref_train);
        @(negedge clk);
        freeze = 1'b1;
        repeat (4) @(negedge clk);
        train_restart[0] = 1'b1;
        dev[0].mpr = 0;
        dev[0].wlvl = 0;
        dev[0].vref_train = 0;
        dev[0].pda = 0;
        dev[0].gap = 0;
        @(negedge clk);
        train_restart[0] = 1'b0;
        repeat (4) @(negedge clk);
        freeze = 1'b0;
      end
      begin
        // Restart rank 0 in its per-device VREFDQ writes, after the error
        // unit has restored MR3 and MR6 on every device
        wait (dev[0].pda);
        repeat (60) @(posedge clk);
        @(negedge clk);
        freeze = 1'b1;
        repeat (4) @(negedge clk);
        train_restart[0] = 1'b1;
        dev[0].pda = 0;
        dev[0].vref_train = 0;
        dev[0].gap = 0;
        for (int l = 0; l < LANES; l++) begin
          dev[0].vref[l] = mr_copy[0][6] & 6'h3F;
          dev[0].vref_now[l] = dev[0].vref[l];
        end
        @(negedge clk);
        train_restart[0] = 1'b0;
        repeat (4) @(negedge clk);
        freeze = 1'b0;
        pda_restarts++;
      end
      begin
        // Restart rank 1 in MPR mode, as the read recovery would, which
        // restores no mode register
        wait (dev[1].mpr);
        repeat (100) @(posedge clk);
        @(negedge clk);
        freeze = 1'b1;
        repeat (4) @(negedge clk);
        if (dev[1].mpr) mpr_restarts++;
        train_restart[1] = 1'b1;
        @(negedge clk);
        train_restart[1] = 1'b0;
        repeat (4) @(negedge clk);
        freeze = 1'b0;
      end
    join
    wait_done(1500000);
    if (pda_restarts != 1) fail("restart in the VREFDQ writes not exercised");
    if (mpr_restarts != 1) fail("restart in MPR mode not exercised");
    $display("noise: %0d training writes, %0d training reads", wr_count, rd_count);
    check_accuracy(2, total, far);
    $display("noise: %0d of %0d lanes and bits more than 2 taps from the centre", far, total);
    if (far * 50 > total) fail("fewer than 98 % of lanes within 2 taps");
    if (abort_seen_exit == 0) fail("abort not exercised");
    for (int r = 0; r < 2; r++)
      if (dev[r].mpr || dev[r].wlvl || dev[r].vref_train || dev[r].pda)
        fail("rank left in a training mode");

    // ------------------------------------------------------------------------
    // Window rules without noise: islands, end of line, ragged, no eye,
    // majority and narrow, rank 0 only, five samples
    // ------------------------------------------------------------------------
    noise_pct = 0;
    reset_model();
    plant_random();
    gate_eye[0][2] = eye_of(10, 18);
    gate_eye[0][2].lo2 = 30;
    gate_eye[0][2].hi2 = 40;
    gate_eye[0][5] = eye_of(0, 12);
    for (int i = 0; i < 8; i++) begin
      rdq_eye[0][3*8+i] = eye_of(20, 35);
      rdq_eye[0][3*8+i].ragged = (i == 5);
    end
    wdq_eye[0][7] = eye_of(1, 0);
    wlvl_eye[0][1] = eye_of(30, 32);
    force_fail_first[4] = 2;
    force_fail_first[6] = 3;
    int_count = 0;
    reg_write(12'h404, 32'h023F_0435);
    reg_write(12'h500 + 4 * 2, 32'h0000_2100);  // GATE of lane 2 held at 0x21
    reg_write(12'h500 + 4 * 7, 32'h0033_0000);  // WDQ of lane 7 held at 0x33
    reg_write(12'h500 + 4 * 5, 32'h0000_0000);  // GATE of lane 5 held at 0
    reg_write(12'h600 + 4 * 7, 32'h2222_2222);  // RDQ of bits 28..31 held at 0x22
    reg_write(12'h600 + 4 * 12, 32'h4444_4444);  // RDQ of bits 48..55 held at 0x44
    reg_write(12'h600 + 4 * 13, 32'h4444_4444);
    reg_write(12'h400, 32'h3D);
    start_training();
    wait_done(1500000);

    // Expected codes: (step, lane, code)
    reg_read(12'h440 + 4 * 0, value);
    code = (value >> (3 * 1)) & 7;
    if (code != CODE_NARROW) fail($sformatf("WLVL lane 1 code %0d, expected NARROW", code));
    reg_read(12'h440 + 4 * 1, value);
    code = (value >> (3 * 2)) & 7;
    if (code != CODE_ISLANDS) fail($sformatf("GATE lane 2 code %0d, expected ISLANDS", code));
    code = (value >> (3 * 5)) & 7;
    if (code != CODE_EDGE) fail($sformatf("GATE lane 5 code %0d, expected EDGE", code));
    if ((value & ~((7 << 6) | (7 << 15))) != 0) fail($sformatf("GATE codes %08x", value));
    reg_read(12'h440 + 4 * 2, value);
    code = (value >> (3 * 3)) & 7;
    if (code != CODE_RAGGED) fail($sformatf("DESKEW lane 3 code %0d, expected RAGGED", code));
    code = (value >> (3 * 6)) & 7;
    if (code != CODE_NONE) fail($sformatf("DESKEW lane 6 code %0d, expected NONE", code));
    code = (value >> (3 * 4)) & 7;
    if (code != CODE_OK) fail($sformatf("DESKEW lane 4 (3 of 5 samples) code %0d", code));
    reg_read(12'h440 + 4 * 3, value);
    code = (value >> (3 * 7)) & 7;
    if (code != CODE_NONE) fail($sformatf("VREF lane 7 code %0d, expected NONE", code));
    reg_read(12'h420, value);
    if (value[2] != 1'b1) fail($sformatf("TRN_STATUS %08x", value));

    // Failed lanes hold their earlier values, passing lanes are exact
    if (tap_gate[0][2] != 8'h21) fail($sformatf("GATE lane 2 tap %0d, not its held value", tap_gate[0][2]));
    if (tap_gate[0][5] != 0) fail("GATE lane 5 given a value");
    if (tap_wdq[0][7] != 8'h33) fail($sformatf("WDQ lane 7 tap %0d, not its held value", tap_wdq[0][7]));
    if (tap_rdq[0][30] != (20 + 35) / 2 || tap_rdq[0][24] != (20 + 35) / 2)
      fail("passing bits of a ragged lane lost their results");
    if (tap_rdq[0][3*8+5] != 8'h22) fail("ragged bit given a value");
    if (tap_rdq[0][6*8] != 8'h44) fail("bit with no majority given a value");
    if (dev[0].vref[7] != (mr_copy[0][6] & 6'h3F)) fail("device without a VREF window changed");
    for (int l = 0; l < LANES; l++) begin
      if (l != 2 && l != 5 && tap_gate[0][l] != (gate_eye[0][l].lo + gate_eye[0][l].hi) / 2)
        fail($sformatf("GATE lane %0d tap %0d, centre %0d", l, tap_gate[0][l],
                       (gate_eye[0][l].lo + gate_eye[0][l].hi) / 2));
      if (l != 1 && tap_wlvl[0][l] != wlvl_eye[0][l].lo) fail($sformatf("WLVL lane %0d", l));
    end
    if (gate_sweeps[0] != 4) fail($sformatf("%0d GATE sweeps, expected 4 with 3 retries", gate_sweeps[0]));
    if (int_count != 5) fail($sformatf("%0d training failure interrupts, expected 5", int_count));
    if (tap_rdq[1][0] != 0 || mrs_count == 0) fail("rank 1 touched");

    // Firmware writes a result and applies it
    reg_write(12'h500 + 4 * 5, 32'h0012_3456);
    reg_write(12'h400, 32'h13D);
    repeat (1000) @(posedge clk);
    if (tap_gate[0][5] != 8'h34 || tap_wdq[0][5] != 8'h12 || tap_wlvl[0][5] != 8'h56)
      fail("APPLY did not write the stored results");

    $display("window rules: done");

    // ------------------------------------------------------------------------
    // Start with lines queued, a drift measurement holding its rank, a drift
    // tap write under way and a refresh sequence on rank 0
    // ------------------------------------------------------------------------
    reg_write(12'h400, 32'h3D);
    @(negedge clk);
    queues_empty = 1'b0;
    drift_busy = 1'b1;
    drift_tap_valid = 1'b1;
    ref_hold[0] = 1'b1;
    value = tap_writes;
    total = mrs_count;
    train_start = 1'b1;
    @(negedge clk);
    train_start = 1'b0;
    repeat (3) @(posedge clk);
    if (train_done) fail("train_done kept after train_start");
    repeat (50) begin
      @(posedge clk);
      if (train_busy || train_hold != '0) fail("training took a rank while lines were queued");
    end
    @(negedge clk);
    queues_empty = 1'b1;
    repeat (50) begin
      @(posedge clk);
      if (train_busy) fail("training started under a drift tap write");
    end
    if (tap_writes != value) fail("training tap write before the drift tap write ended");
    @(negedge clk);
    drift_tap_valid = 1'b0;
    repeat (50) begin
      @(posedge clk);
      if (train_busy) fail("training started while drift held a rank");
    end
    if (tap_writes != value) fail("training tap write before drift released its rank");
    @(negedge clk);
    drift_busy = 1'b0;
    repeat (3) @(posedge clk);
    if (!train_busy) fail("training did not start once the lines drained");
    repeat (200) begin
      @(posedge clk);
      if (m_mnt_valid && m_mnt_rank == 1'b0) fail("training command on a rank in a refresh sequence");
    end
    if (mrs_count != total) fail("training entered a mode during the refresh sequence");
    @(negedge clk);
    ref_hold[0] = 1'b0;
    wait_done(1500000);
    for (int r = 0; r < 2; r++)
      if (in_training_mode(r)) fail("rank left in a training mode after the restart");
    $display("start under traffic: done");

    // ------------------------------------------------------------------------
    // TRAIN_START during a DESKEW run and during an APPLY: a second run
    // follows, and train_done stays low until that run has finished
    // ------------------------------------------------------------------------
    noise_pct = 0;
    reset_model();
    plant_random();
    reg_write(12'h400, 32'h11);
    run_starts = 0;
    start_watch = 1;
    start_training();
    wait (tap_rdq[0][0] == 20);
    if (!train_busy) fail("DESKEW run not busy at tap 20");
    @(negedge clk);
    train_start = 1'b1;
    @(negedge clk);
    train_start = 1'b0;
    while (!train_done) @(posedge clk);
    if (run_starts != 2 || train_busy)
      fail($sformatf("train_done set after %0d runs with train_busy %0d, the run of the second TRAIN_START not finished",
                     run_starts, train_busy));
    late_request = 0;
    repeat (4000) begin
      @(posedge clk);
      if ((train_busy || m_mnt_valid || m_tap_valid || !train_done) && late_request == 0) late_request = cyc;
    end
    if (late_request != 0) fail($sformatf("training ran again at cycle %0d after train_done was set", late_request));

    reg_write(12'h400, 32'h111);
    while (!train_busy) @(posedge clk);
    @(negedge clk);
    train_start = 1'b1;
    @(negedge clk);
    train_start = 1'b0;
    repeat (2) @(posedge clk);
    if (train_done) fail("train_done still set 2 clocks after a TRAIN_START during an APPLY");
    while (!(train_done && !train_busy)) @(posedge clk);
    if (run_starts != 3)
      fail($sformatf("train_done set after %0d runs, the run asked for during the APPLY not finished", run_starts));
    start_watch = 0;
    $display("start during a run: done");

    // ------------------------------------------------------------------------
    // VREFDQ windows spread over the swept range, most of them away from the
    // copy's value of 24, rank 0 only, VREF step, 10 % noise
    // ------------------------------------------------------------------------
    noise_pct = 10;
    reset_model();
    plant_random();
    for (int l = 0; l < LANES; l++) begin
      int c;
      int h;
      h = $urandom_range(8, 5);
      if (l == 0) c = h + 1;
      else if (l == LANES - 1) c = 49 - h;
      else c = $urandom_range(49 - h, h + 1);
      vref_eye[0][l] = eye_of(c - h, c + h);
    end
    int_before = int_count;
    reg_write(12'h404, 32'h023F_0437);
    reg_write(12'h400, 32'h21);
    wdq_sweeps = 0;
    start_training();
    fork
      begin
        // refresh pause at the second search code, after the four sweeps
        // at the copy's value, then back at the same code
        int code;
        wait (wdq_sweeps >= 6);
        abort_during_training(0, 300);
        code = wdq_code;
        pause_code_seen = 0;
        pause_watch = 1;
        wait (pause_code_seen);
        pause_watch = 0;
        if (pause_code != code)
          fail($sformatf("VREFDQ search: write centering went on at code %0d after the pause, %0d before it",
                         pause_code, code));
        if (code == (mr_copy[0][6] & 6'h3F)) fail("VREFDQ search: pause not taken during the search");
      end
      wait_done(1500000);
    join
    for (int l = 0; l < LANES; l++) begin
      int centre;
      centre = (vref_eye[0][l].lo + vref_eye[0][l].hi) / 2;
      if (dev[0].vref[l] - centre > 1 || centre - dev[0].vref[l] > 1)
        fail($sformatf("VREFDQ search: device %0d VREFDQ %0d, eye centre %0d", l, dev[0].vref[l], centre));
      centre = (wdq_eye[0][l].lo + wdq_eye[0][l].hi) / 2;
      if (tap_wdq[0][l] - centre > 2 || centre - tap_wdq[0][l] > 2)
        fail($sformatf("VREFDQ search: lane %0d WDQ %0d, eye centre %0d", l, tap_wdq[0][l], centre));
    end
    reg_read(12'h44C, value);
    if (value != 0) fail($sformatf("VREFDQ search: VREF failure codes %08x", value));
    if (int_count != int_before) fail("VREFDQ search: training failure interrupt raised");
    if (in_training_mode(0)) fail("VREFDQ search: rank 0 left in a training mode");
    $display("VREFDQ search: done");

    // ------------------------------------------------------------------------
    // Halt in the GATE sweep of rank 0, as the error unit signals it after
    // the freeze: the waiting request is withdrawn, the GATE taps go back to
    // their stored results with no failure code or interrupt, TRAIN_START is
    // ignored, and the restart trains again from WLVL
    // ------------------------------------------------------------------------
    noise_pct = 0;
    reset_model();
    plant_random();
    for (int l = 0; l < LANES; l++) reg_write(12'h500 + 4 * l, (8'h10 + l) << 8);
    reg_read(12'h444, fail_before);
    if (fail_before == 0) fail("no GATE failure code of the earlier run left to keep");
    int_before = int_count;
    reg_write(12'h400, 32'h3D);
    gate_watch = 1;
    start_training();
    wait (gate_point_hit);
    @(negedge clk);
    freeze = 1'b1;
    repeat (10) @(negedge clk);
    halt = 1'b1;
    halt_at = cyc;
    late_request = 0;
    done_seen = 0;
    busy_fell = 0;
    repeat (1000) begin
      @(posedge clk);
      if (m_mnt_valid && cyc - halt_at > 20 && late_request == 0) late_request = cyc;
      if (train_done && done_seen == 0) done_seen = cyc;
      if (!train_busy && busy_fell == 0) busy_fell = cyc;
    end
    if (late_request != 0)
      fail($sformatf("training request still offered at cycle %0d, 20 clocks after the halt", late_request));
    if (done_seen != 0) fail($sformatf("train_done set under the halt at cycle %0d", done_seen));
    if (busy_fell == 0) fail("train_busy still set 1000 clocks after the halt");
    if (halt_taps < LANES) fail($sformatf("%0d tap writes under the halt, the GATE taps not written back", halt_taps));
    for (int l = 0; l < LANES; l++)
      if (tap_gate[0][l] != 8'h10 + l)
        fail($sformatf("GATE tap of lane %0d is %0d under the halt, its stored result is %0d", l,
                       tap_gate[0][l], 8'h10 + l));
    reg_read(12'h444, value);
    if (value != fail_before) fail($sformatf("GATE failure codes %08x changed to %08x by the halt", fail_before, value));
    if (int_count != int_before) fail("training failure interrupt raised by the halted step");
    reg_read(12'h420, value);
    if (value[1:0] != 2'b00) fail($sformatf("TRN_STATUS %08x under the halt", value));

    // TRAIN_START while halted
    total = tap_writes;
    value = mrs_count;
    @(negedge clk);
    train_start = 1'b1;
    @(negedge clk);
    train_start = 1'b0;
    repeat (500) begin
      @(posedge clk);
      if (train_busy || m_mnt_valid) begin
        fail("TRAIN_START taken while halted");
        break;
      end
    end
    if (tap_writes != total) fail("tap write after TRAIN_START while halted");

    // Restart: the devices are reset and initialization runs again
    @(negedge clk);
    halt = 1'b0;
    freeze = 1'b0;
    init_done = 1'b0;
    restart_watch = 1;
    reset_devices();
    repeat (50) begin
      @(posedge clk);
      if (train_busy || m_mnt_valid || m_tap_valid) begin
        fail("training active during the re-initialization");
        break;
      end
    end
    if (tap_writes != total) fail("tap write during the re-initialization");
    @(negedge clk);
    init_done = 1'b1;
    repeat (5) @(posedge clk);
    if (!train_busy) fail("boot training did not start after the restart");
    wait_done(1500000);
    if (restart_clears != 4) fail($sformatf("%0d RDOFS and PROBE clears before the first step, expected 4", restart_clears));
    if (restart_kind != KIND_WLVL || restart_rank != 0)
      fail($sformatf("first step after the restart wrote kind %0d to rank %0d, expected WLVL on rank 0",
                     restart_kind, restart_rank));
    if (restart_mr != 1 || !restart_a7) fail($sformatf("first MRS after the restart to MR%0d", restart_mr));
    for (int l = 0; l < LANES; l++)
      if (tap_gate[0][l] != (gate_eye[0][l].lo + gate_eye[0][l].hi) / 2)
        fail($sformatf("GATE lane %0d tap %0d after the restart, centre %0d", l, tap_gate[0][l],
                       (gate_eye[0][l].lo + gate_eye[0][l].hi) / 2));
    reg_read(12'h444, value);
    if (value != 0) fail($sformatf("GATE failure codes %08x after the restart with clean eyes", value));
    $display("halt: done");

    // ------------------------------------------------------------------------
    // Halt in the VREF step of rank 0, as CTRL.INIT_START makes it: the halt
    // lasts at least seven clocks and until train_busy has fallen, and the
    // restart then drops init_done at once. Halted in the write centering
    // sweep, the WDQ taps go back to the stored results from before the
    // step; halted in the VREFDQ sweep, to the write centering results
    // stored when write centering ended.
    // ------------------------------------------------------------------------
    for (int part = 0; part < 2; part++) begin
      string what;
      int wdq_expect[LANES];
      int vref_fail_before;
      what = (part == 0) ? "halt in write centering" : "halt in the VREFDQ sweep";
      noise_pct = 0;
      reset_model();
      plant_random();
      for (int l = 0; l < LANES; l++) reg_write(12'h500 + 4 * l, (8'h18 + l) << 16);
      for (int l = 0; l < LANES; l++)
        wdq_expect[l] = (part == 0) ? 8'h18 + l : (wdq_eye[0][l].lo + wdq_eye[0][l].hi) / 2;
      int_before = int_count;
      reg_write(12'h400, 32'h21);
      wdq_point_hit = 0;
      wdq_watch = (part == 0);
      start_training();
      if (part == 0) wait (wdq_point_hit);
      else wait (dev[0].vref_train && dev[0].vref_now[0] == HALT_VREF);
      wdq_watch = 0;
      repeat ($urandom_range(8, 0)) @(negedge clk);

      // freeze, reads drain, then the halt of the restart
      @(negedge clk);
      freeze = 1'b1;
      repeat (16 + $urandom_range(8, 0)) @(negedge clk);
      reg_read(12'h44C, vref_fail_before);
      @(negedge clk);
      halt = 1'b1;
      vref_halted = 1;
      vref_halt_taps = 0;
      vref_halt_others = 0;
      halt_at = cyc;
      repeat (7) @(negedge clk);
      while (train_busy && cyc - halt_at < 400) @(negedge clk);
      if (train_busy) fail($sformatf("%s: train_busy still set 400 clocks after the halt", what));
      halt = 1'b0;
      freeze = 1'b0;
      init_done = 1'b0;
      reset_devices();
      late_request = 0;
      done_seen = 0;
      busy_seen = 0;
      repeat (400) begin
        @(posedge clk);
        if (m_mnt_valid && late_request == 0) late_request = cyc;
        if (train_done && done_seen == 0) done_seen = cyc;
        if ((train_busy || m_tap_valid) && busy_seen == 0) busy_seen = cyc;
      end
      vref_halted = 0;
      if (late_request != 0)
        fail($sformatf("%s: training request offered at cycle %0d in the re-initialization", what, late_request));
      if (done_seen != 0) fail($sformatf("%s: train_done set at cycle %0d", what, done_seen));
      if (busy_seen != 0)
        fail($sformatf("%s: train_busy or a tap write at cycle %0d in the re-initialization", what, busy_seen));
      if (vref_halt_taps < LANES)
        fail($sformatf("%s: %0d WDQ tap writes after the halt, the taps not written back", what, vref_halt_taps));
      if (vref_halt_others != 0)
        fail($sformatf("%s: %0d tap writes of another kind or rank after the halt", what, vref_halt_others));
      for (int l = 0; l < LANES; l++) begin
        if (tap_wdq[0][l] != wdq_expect[l])
          fail($sformatf("%s: WDQ tap of lane %0d is %0d in the re-initialization, %0d expected", what, l,
                         tap_wdq[0][l], wdq_expect[l]));
        reg_read(12'h500 + 4 * l, value);
        if (value[23:16] != wdq_expect[l])
          fail($sformatf("%s: stored WDQ of lane %0d is %0d, %0d expected", what, l, value[23:16],
                         wdq_expect[l]));
      end
      reg_read(12'h44C, value);
      if (value != vref_fail_before)
        fail($sformatf("%s: VREF failure codes %08x changed to %08x by the halt", what, vref_fail_before, value));
      if (int_count != int_before) fail($sformatf("%s: training failure interrupt raised", what));
      reg_read(12'h420, value);
      if (value[1:0] != 2'b00) fail($sformatf("%s: TRN_STATUS %08x in the re-initialization", what, value));

      // boot training after the restart
      @(negedge clk);
      init_done = 1'b1;
      repeat (5) @(posedge clk);
      if (!train_busy) fail($sformatf("%s: boot training did not start after the restart", what));
      wait_done(1500000);
      for (int l = 0; l < LANES; l++) begin
        if (tap_wdq[0][l] != (wdq_eye[0][l].lo + wdq_eye[0][l].hi) / 2)
          fail($sformatf("%s: WDQ lane %0d tap %0d after the restart, centre %0d", what, l, tap_wdq[0][l],
                         (wdq_eye[0][l].lo + wdq_eye[0][l].hi) / 2));
        if (dev[0].vref[l] - (vref_eye[0][l].lo + vref_eye[0][l].hi) / 2 > 1 ||
            (vref_eye[0][l].lo + vref_eye[0][l].hi) / 2 - dev[0].vref[l] > 1)
          fail($sformatf("%s: device %0d VREFDQ %0d after the restart", what, l, dev[0].vref[l]));
      end
      if (in_training_mode(0)) fail($sformatf("%s: rank 0 left in a training mode", what));
      $display("%s: done", what);
    end
    if (errors != 0) begin
      $display("TEST tb_train FAIL: %0d errors", errors);
    end else begin
      $display("TEST tb_train PASS");
    end
    $finish;
  end

endmodule
