// ============================================================================
// tb_datapath.sv : data path unit testbench
// ============================================================================
`include "scd_defs.vh"

module tb_datapath;
  import datapath_model::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int WATCHDOG = 100000;
  localparam int RD_LAT_R0 = 40;
  localparam int RD_LAT_R1 = 45;
  localparam int RD_TOL = 2;
  localparam int WR_ENTRIES = 48;
  localparam int RD_ENTRIES = 64;
  localparam int SMALL_ENTRIES = 4;

  localparam logic [2:0] PORT_SCRUB = `SCD_PORT_SCRUB;

  // ==========================================================================
  // Clock, reset, cycle count
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;
  int   errors = 0;
  int   seed = 1;

  always #5 clk = !clk;

  always @(posedge clk) cyc <= cyc + 1;

  initial begin
    #(10 * WATCHDOG);
    $display("TEST tb_datapath FAIL: watchdog at cycle %0d", cyc);
    $fatal(1, "watchdog");
  end

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, message);
    if ($test$plusargs("first_error_fatal")) $fatal(1, "stopped at the first error");
    if (errors > 20) begin
      $display("TEST tb_datapath FAIL: too many errors");
      $fatal(1, "too many errors");
    end
  endtask

  // ==========================================================================
  // Main instance: every feature built in
  // ==========================================================================
  logic [              `SCD_CFG_DFI_W-1:0] cfg_dfi = '0;
  logic [                 `SCD_FEAT_W-1:0] cfg_feat = '0;
  logic [               `SCD_DQ_BYTES-1:0] pda_mask = '0;
  logic                                    wdb_wr_en = 0;
  logic [                  `SCD_IDX_W-1:0] wdb_wr_slot = '0;
  logic [                 `SCD_LINE_W-1:0] wdb_wr_data = '0;
  logic [            `SCD_LINE_MASK_W-1:0] wdb_wr_mask = '0;
  logic                                    info_wr_en = 0;
  logic                                    info_wr_write = 0;
  logic [                  `SCD_IDX_W-1:0] info_wr_entry = '0;
  logic [             `SCD_REQ_PORT_W-1:0] info_wr_port = '0;
  logic [             `SCD_ROB_SLOT_W-1:0] info_wr_slot = '0;
  logic [            `SCD_LINE_ADDR_W-1:0] info_wr_addr = '0;

  logic [                 `SCD_PHASES-1:0] slot_valid = '0;
  logic [      `SCD_PHASES*`SCD_CMD_W-1:0] slot_cmd = '0;
  logic [                 `SCD_PHASES-1:0] slot_rank = '0;
  logic [       `SCD_PHASES*`SCD_BG_W-1:0] slot_bg = '0;
  logic [       `SCD_PHASES*`SCD_BA_W-1:0] slot_ba = '0;
  logic [`SCD_PHASES*`SCD_DRAM_ADDR_W-1:0] slot_addr = '0;
  logic [      `SCD_PHASES*`SCD_SRC_W-1:0] slot_src = '0;
  logic [      `SCD_PHASES*`SCD_TAG_W-1:0] slot_tag = '0;

  logic                                    fwd_valid = 0;
  logic [                  `SCD_IDX_W-1:0] fwd_rd_entry = '0;
  logic [                  `SCD_IDX_W-1:0] fwd_wr_entry = '0;
  logic                                    fwd_ready;

  logic                                    m_wbeat_valid;
  logic [                             1:0] m_wbeat_phase;
  logic [                `SCD_BURST_W-1:0] m_wbeat_data;
  logic [           `SCD_BURST_MASK_W-1:0] m_wbeat_mask_n;
  logic                                    m_wbeat_bl10;
  logic [           `SCD_PHASE_DATA_W-1:0] m_wbeat_tail_data;
  logic [           `SCD_PHASE_MASK_W-1:0] m_wbeat_tail_mask_n;
  logic [                `SCD_BURST_W-1:0] trn_wdata = '0;
  logic [               `SCD_DQ_BYTES-1:0] trn_pda_mask = '0;

  logic [                 `SCD_PHASES-1:0] s_rword_valid = '0;
  logic [                `SCD_BURST_W-1:0] s_rword_data = '0;
  logic [           `SCD_BURST_MASK_W-1:0] s_rword_dbi_n = '1;

  logic [                 `SCD_TIME_W-1:0] err_now = '0;
  logic [              `SCD_CFG_ERR_W-1:0] cfg_err = '0;
  logic                                    rd_discard_valid = 0;
  logic                                    rd_discard_all = 0;
  logic [                 `SCD_TIME_W-1:0] rd_discard_since = '0;
  logic                                    rd_quiet = 0;
  logic                                    rd_fail_valid = 0;
  logic [                  `SCD_TAG_W-1:0] rd_fail_tag = '0;
  logic                                    rd_fault_valid;
  logic [                  `SCD_RDF_W-1:0] rd_fault_kind;
  logic                                    rd_fault_rank;
  logic [                  `SCD_TAG_W-1:0] rd_fault_tag;
  logic [                  `SCD_SRC_W-1:0] rd_fault_src;
  logic                                    rd_inflight;
  logic                                    rd_tag_full;
  logic                                    rd_tag_one;
  logic [                             1:0] ecc_src;
  logic                                    mrd_valid;
  logic [                  `SCD_SRC_W-1:0] mrd_src;
  logic [                `SCD_BURST_W-1:0] mrd_data;
  logic [           `SCD_BURST_MASK_W-1:0] mrd_dbi_n;

  logic                                    rret_valid;
  logic [             `SCD_REQ_PORT_W-1:0] rret_port;
  logic [             `SCD_ROB_SLOT_W-1:0] rret_slot;
  logic [                 `SCD_LINE_W-1:0] rret_data;
  logic                                    rret_poison;
  logic                                    rd_done_valid;
  logic [                  `SCD_IDX_W-1:0] rd_done_entry;
  logic                                    rmw_done_valid;
  logic [                  `SCD_IDX_W-1:0] rmw_done_entry;
  logic                                    rmw_done_keep;
  logic                                    ecc_ce;
  logic                                    ecc_ue;
  logic [              `SCD_ECC_LOG_W-1:0] ecc_log;
  logic                                    rd_timing_err;

  scd_datapath #(
      .ECC_EN    (1),
      .DBI_EN    (1),
      .WCRC_EN   (1),
      .RD_ENTRIES(RD_ENTRIES),
      .WR_ENTRIES(WR_ENTRIES)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_dfi       (cfg_dfi),
      .cfg_feat      (cfg_feat),
      .pda_mask      (pda_mask),
      .wdb_wr_en     (wdb_wr_en),
      .wdb_wr_slot   (wdb_wr_slot),
      .wdb_wr_data   (wdb_wr_data),
      .wdb_wr_mask   (wdb_wr_mask),
      .info_wr_en    (info_wr_en),
      .info_wr_write (info_wr_write),
      .info_wr_entry (info_wr_entry),
      .info_wr_port  (info_wr_port),
      .info_wr_slot  (info_wr_slot),
      .info_wr_addr  (info_wr_addr),
      .slot_valid    (slot_valid),
      .slot_cmd      (slot_cmd),
      .slot_rank     (slot_rank),
      .slot_bg       (slot_bg),
      .slot_ba       (slot_ba),
      .slot_addr     (slot_addr),
      .slot_src      (slot_src),
      .slot_tag      (slot_tag),
      .fwd_valid     (fwd_valid),
      .fwd_rd_entry  (fwd_rd_entry),
      .fwd_wr_entry  (fwd_wr_entry),
      .fwd_ready     (fwd_ready),
      .m_wbeat_valid (m_wbeat_valid),
      .m_wbeat_phase (m_wbeat_phase),
      .m_wbeat_data  (m_wbeat_data),
      .m_wbeat_mask_n(m_wbeat_mask_n),
      .m_wbeat_bl10  (m_wbeat_bl10),
      .m_wbeat_tail_data  (m_wbeat_tail_data),
      .m_wbeat_tail_mask_n(m_wbeat_tail_mask_n),
      .trn_wdata     (trn_wdata),
      .trn_pda_mask  (trn_pda_mask),
      .s_rword_valid (s_rword_valid),
      .s_rword_data  (s_rword_data),
      .s_rword_dbi_n (s_rword_dbi_n),
      .rret_valid    (rret_valid),
      .rret_port     (rret_port),
      .rret_slot     (rret_slot),
      .rret_data     (rret_data),
      .rret_poison   (rret_poison),
      .rd_done_valid (rd_done_valid),
      .rd_done_entry (rd_done_entry),
      .rmw_done_valid(rmw_done_valid),
      .rmw_done_entry(rmw_done_entry),
      .rmw_done_keep (rmw_done_keep),
      .ecc_ce        (ecc_ce),
      .ecc_ue        (ecc_ue),
      .ecc_log       (ecc_log),
      .ecc_src       (ecc_src),
      .rd_timing_err (rd_timing_err),
      .err_now         (err_now),
      .cfg_err         (cfg_err),
      .rd_discard_valid(rd_discard_valid),
      .rd_discard_all  (rd_discard_all),
      .rd_discard_since(rd_discard_since),
      .rd_quiet        (rd_quiet),
      .rd_fail_valid   (rd_fail_valid),
      .rd_fail_tag     (rd_fail_tag),
      .rd_fault_valid  (rd_fault_valid),
      .rd_fault_kind   (rd_fault_kind),
      .rd_fault_rank   (rd_fault_rank),
      .rd_fault_tag    (rd_fault_tag),
      .rd_fault_src    (rd_fault_src),
      .rd_inflight     (rd_inflight),
      .rd_tag_full     (rd_tag_full),
      .rd_tag_one      (rd_tag_one),
      .mrd_valid       (mrd_valid),
      .mrd_src         (mrd_src),
      .mrd_data        (mrd_data),
      .mrd_dbi_n       (mrd_dbi_n)
  );

  // ==========================================================================
  // Minimal instance: ECC and DBI built out, four entries
  // ==========================================================================
  logic [`SCD_FEAT_W-1:0] min_cfg_feat = '0;
  logic min_wdb_wr_en = 0;
  logic [`SCD_IDX_W-1:0] min_wdb_wr_slot = '0;
  logic [`SCD_LINE_W-1:0] min_wdb_wr_data = '0;
  logic [`SCD_LINE_MASK_W-1:0] min_wdb_wr_mask = '0;
  logic min_info_wr_en;
  logic [`SCD_PHASES-1:0] min_slot_valid = '0;
  logic [`SCD_PHASES*`SCD_CMD_W-1:0] min_slot_cmd = '0;
  logic [`SCD_PHASES*`SCD_TAG_W-1:0] min_slot_tag = '0;
  logic [`SCD_PHASES-1:0] min_s_rword_valid = '0;
  logic [`SCD_BURST_W-1:0] min_s_rword_data = '0;

  logic min_fwd_ready;
  logic min_wbeat_valid;
  logic [1:0] min_wbeat_phase;
  logic [`SCD_BURST_W-1:0] min_wbeat_data;
  logic [`SCD_BURST_MASK_W-1:0] min_wbeat_mask_n;
  logic min_rret_valid;
  logic [`SCD_REQ_PORT_W-1:0] min_rret_port;
  logic [`SCD_ROB_SLOT_W-1:0] min_rret_slot;
  logic [`SCD_LINE_W-1:0] min_rret_data;
  logic min_rret_poison;
  logic min_rd_done_valid;
  logic [`SCD_IDX_W-1:0] min_rd_done_entry;
  logic min_rmw_done_valid;
  logic [`SCD_IDX_W-1:0] min_rmw_done_entry;
  logic min_rmw_done_keep;
  logic min_ecc_ce;
  logic min_ecc_ue;
  logic [`SCD_ECC_LOG_W-1:0] min_ecc_log;
  logic min_rd_timing_err;

  scd_datapath #(
      .ECC_EN    (0),
      .DBI_EN    (0),
      .WCRC_EN   (0),
      .RD_ENTRIES(SMALL_ENTRIES),
      .WR_ENTRIES(SMALL_ENTRIES)
  ) u_min (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_dfi       (cfg_dfi),
      .cfg_feat      (min_cfg_feat),
      .pda_mask      (pda_mask),
      .wdb_wr_en     (min_wdb_wr_en),
      .wdb_wr_slot   (min_wdb_wr_slot),
      .wdb_wr_data   (min_wdb_wr_data),
      .wdb_wr_mask   (min_wdb_wr_mask),
      .info_wr_en    (min_info_wr_en),
      .info_wr_write (info_wr_write),
      .info_wr_entry (info_wr_entry),
      .info_wr_port  (info_wr_port),
      .info_wr_slot  (info_wr_slot),
      .info_wr_addr  (info_wr_addr),
      .slot_valid    (min_slot_valid),
      .slot_cmd      (min_slot_cmd),
      .slot_rank     ('0),
      .slot_bg       ('0),
      .slot_ba       ('0),
      .slot_addr     ('0),
      .slot_src      ('0),
      .slot_tag      (min_slot_tag),
      .fwd_valid     (1'b0),
      .fwd_rd_entry  ('0),
      .fwd_wr_entry  ('0),
      .fwd_ready     (min_fwd_ready),
      .m_wbeat_valid (min_wbeat_valid),
      .m_wbeat_phase (min_wbeat_phase),
      .m_wbeat_data  (min_wbeat_data),
      .m_wbeat_mask_n(min_wbeat_mask_n),
      .s_rword_valid (min_s_rword_valid),
      .s_rword_data  (min_s_rword_data),
      .s_rword_dbi_n ('1),
      .rret_valid    (min_rret_valid),
      .rret_port     (min_rret_port),
      .rret_slot     (min_rret_slot),
      .rret_data     (min_rret_data),
      .rret_poison   (min_rret_poison),
      .rd_done_valid (min_rd_done_valid),
      .rd_done_entry (min_rd_done_entry),
      .rmw_done_valid(min_rmw_done_valid),
      .rmw_done_entry(min_rmw_done_entry),
      .rmw_done_keep (min_rmw_done_keep),
      .ecc_ce        (min_ecc_ce),
      .ecc_ue        (min_ecc_ue),
      .ecc_log       (min_ecc_log),
      .rd_timing_err (min_rd_timing_err),
      .err_now         (err_now),
      .cfg_err         ('0),
      .rd_discard_valid(1'b0),
      .rd_discard_all  (1'b0),
      .rd_discard_since('0),
      .rd_quiet        (1'b0),
      .rd_fail_valid   (1'b0),
      .rd_fail_tag     ('0)
  );

  // ==========================================================================
  // Leaf instances
  // ==========================================================================
  logic [63:0] enc_data = '0;
  logic [7:0] enc_check;
  logic [63:0] dec_data = '0;
  logic [7:0] dec_check = '0;
  logic [63:0] dec_data_out;
  logic [7:0] dec_syndrome;
  logic dec_single;
  logic dec_double;
  logic dbi_enable = 0;
  logic [7:0] dbi_data = '0;
  logic [7:0] dbi_data_out;
  logic dbi_n;

  scd_secded_enc u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  scd_secded_dec u_dec (
      .data      (dec_data),
      .check     (dec_check),
      .data_out  (dec_data_out),
      .syndrome  (dec_syndrome),
      .err_single(dec_single),
      .err_double(dec_double)
  );

  scd_dbi u_dbi (
      .enable  (dbi_enable),
      .data    (dbi_data),
      .data_out(dbi_data_out),
      .dbi_n   (dbi_n)
  );

  // ==========================================================================
  // Stimulus plans, applied one clock at a time
  // ==========================================================================
  typedef struct {
    logic [3:0] cmd;
    logic [1:0] phase;
    logic       rank;
    logic [2:0] src;
    logic [6:0] tag;
  } slot_plan_t;

  typedef struct {
    logic [3:0] valid;
    burst_t     data;
    bmask_t     dbi_n;
  } line_plan_t;

  typedef struct {
    logic [5:0] slot;
    line_t      data;
    lmask_t     mask;
  } wdb_plan_t;

  slot_plan_t slot_plan[int];
  line_plan_t line_plan[int];
  wdb_plan_t  wdb_plan [int];

  always @(posedge clk) begin
    #1;
    slot_valid    = '0;
    slot_cmd      = '0;
    slot_rank     = '0;
    slot_src      = '0;
    slot_tag      = '0;
    slot_addr     = '0;
    s_rword_valid = '0;
    wdb_wr_en     = 1'b0;
    if (slot_plan.exists(cyc)) begin
      slot_plan_t s;
      s = slot_plan[cyc];
      slot_valid[s.phase] = 1'b1;
      slot_cmd[s.phase*4+:4] = s.cmd;
      slot_rank[s.phase] = s.rank;
      slot_src[s.phase*3+:3] = s.src;
      slot_tag[s.phase*7+:7] = s.tag;
      slot_addr[s.phase*18+:18] = {5'd0, 1'b1, 2'b00, s.tag, 3'b000};
      slot_plan.delete(cyc);
    end
    if (line_plan.exists(cyc)) begin
      s_rword_valid = line_plan[cyc].valid;
      s_rword_data  = line_plan[cyc].data;
      s_rword_dbi_n = line_plan[cyc].dbi_n;
      line_plan.delete(cyc);
    end
    if (wdb_plan.exists(cyc)) begin
      wdb_wr_en   = 1'b1;
      wdb_wr_slot = wdb_plan[cyc].slot;
      wdb_wr_data = wdb_plan[cyc].data;
      wdb_wr_mask = wdb_plan[cyc].mask;
      wdb_plan.delete(cyc);
    end
  end

  // ==========================================================================
  // Buffer model
  // ==========================================================================
  line_t  model_data  [WR_ENTRIES];
  lmask_t model_mask  [WR_ENTRIES];
  bit     model_poison[WR_ENTRIES];

  function automatic line_t random_line();
    /* verilator no_inline_task */
    line_t value;
    for (int i = 0; i < 16; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  function automatic lmask_t random_mask();
    /* verilator no_inline_task */
    return {$urandom(), $urandom()};
  endfunction

  function automatic bit ecc_on();
    return cfg_feat[`SCD_FEAT_ECC];
  endfunction

  // ==========================================================================
  // Expected outputs and monitors
  // ==========================================================================
  typedef struct {
    int         when;
    logic [1:0] phase;
    burst_t     data;
    bmask_t     mask_n;
    bit         bl10;
    logic [143:0] tail;
  } wbeat_exp_t;

  typedef struct {
    int         when;
    logic [2:0] port;
    logic [5:0] slot;
    logic [5:0] entry;
    line_t      data;
    bit         poison;
  } rret_exp_t;

  typedef struct {
    int         when;
    logic [1:0] kind;
    logic [6:0] tag;
    bit         rank;
    logic [2:0] src;
  } fault_seen_t;

  typedef struct {
    int         when;
    logic [2:0] src;
    burst_t     data;
    bmask_t     dbi_n;
  } mrd_seen_t;

  fault_seen_t fault_seen[$];
  mrd_seen_t   mrd_seen[$];

  always @(posedge clk) begin
    if (!rst_n) err_now <= '0;
    else err_now <= err_now + 1'b1;
  end

  wbeat_exp_t wbeat_exp[$];
  rret_exp_t rret_exp[$];
  rret_exp_t fwd_exp[int];
  int rmw_seen_entry[$];
  bit rmw_seen_keep[$];
  int ce_count = 0;
  int ue_count = 0;
  int timing_err_count = 0;
  int merge_park_count = 0;
  int fwd_hold_count = 0;
  logic [`SCD_ECC_LOG_W-1:0] last_log;
  logic [1:0] last_ecc_src;

  always @(negedge clk) begin
    if (rst_n) begin
      if (m_wbeat_valid) begin
        if (wbeat_exp.size() == 0) begin
          fail("unexpected write burst");
        end else begin
          wbeat_exp_t e;
          e = wbeat_exp.pop_front();
          if (e.when != cyc) fail($sformatf("write burst at %0d, expected %0d", cyc, e.when));
          if (m_wbeat_phase != e.phase) fail("write burst phase");
          if (m_wbeat_data !== e.data) fail("write burst data");
          if (m_wbeat_mask_n !== e.mask_n) fail("write burst mask");
          if (m_wbeat_bl10 !== e.bl10) fail("write burst length");
          if (e.bl10 && (m_wbeat_tail_data !== e.tail)) begin
            fail($sformatf("write CRC beats %h, expected %h", m_wbeat_tail_data, e.tail));
          end
          if (e.bl10 && (m_wbeat_tail_mask_n !== '1)) fail("write CRC beats mask pins not high");
        end
      end
      if ((wbeat_exp.size() != 0) && (wbeat_exp[0].when < cyc)) begin
        fail("missing write burst");
        void'(wbeat_exp.pop_front());
      end

      if (rret_valid != rd_done_valid) fail("rret_valid and rd_done_valid differ");
      if (rret_valid && fwd_exp.exists(rd_done_entry)) begin
        rret_exp_t e;
        e = fwd_exp[rd_done_entry];
        fwd_exp.delete(rd_done_entry);
        if ((rret_port != e.port) || (rret_slot != e.slot) || (rret_data !== e.data) ||
            (rret_poison != e.poison))
          fail($sformatf("forward return for entry %0d", rd_done_entry));
      end else if (rret_valid) begin
        if (rret_exp.size() == 0) begin
          fail("unexpected read return");
        end else begin
          rret_exp_t e;
          e = rret_exp.pop_front();
          if ((e.when >= 0) && (e.when != cyc))
            fail($sformatf("read return at %0d, expected %0d", cyc, e.when));
          if (rret_port != e.port)
            fail($sformatf(
                 "read return port %0d slot %0d entry %0d, expected %0d %0d %0d",
                 rret_port,
                 rret_slot,
                 rd_done_entry,
                 e.port,
                 e.slot,
                 e.entry
                 ));
          if (rret_slot != e.slot) fail("read return slot");
          if (rd_done_entry != e.entry) fail("rd_done entry");
          if (rret_data !== e.data) fail("read return data");
          if (rret_poison != e.poison) fail("read return poison");
        end
      end
      if ((rret_exp.size() != 0) && (rret_exp[0].when >= 0) && (rret_exp[0].when < cyc)) begin
        fail("missing read return");
        void'(rret_exp.pop_front());
      end

      if (rmw_done_valid) begin
        rmw_seen_entry.push_back(rmw_done_entry);
        rmw_seen_keep.push_back(rmw_done_keep);
      end
      if (ecc_ce) ce_count++;
      if (ecc_ue) ue_count++;
      if (ecc_ce || ecc_ue) last_log = ecc_log;
      if (ecc_ce || ecc_ue) last_ecc_src = ecc_src;
      if (rd_timing_err) timing_err_count++;
      if (rd_timing_err != rd_fault_valid) fail("rd_timing_err differs from rd_fault_valid");
      if (rd_fault_valid)
        fault_seen.push_back('{cyc, rd_fault_kind, rd_fault_tag, rd_fault_rank, rd_fault_src});
      if (mrd_valid) mrd_seen.push_back('{cyc, mrd_src, mrd_data, mrd_dbi_n});
      if (u_dut.g_rmw.u_rmw.merge_park) merge_park_count++;
      if (u_dut.u_rd.hold_load) fwd_hold_count++;
    end
  end

  // ==========================================================================
  // Utility tasks
  // ==========================================================================
  // Stimulus changes 2 time units after the clock edge
  task automatic step();
    @(posedge clk);
    #2;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) step();
  endtask

  task automatic wait_until(int target);
    while (cyc < target) step();
  endtask

  task automatic drain(string name);
    int limit = cyc + 200;
    while (((wbeat_exp.size() != 0) || (rret_exp.size() != 0)) && (cyc < limit)) step();
    wait_cycles(4);
    if (wbeat_exp.size() != 0) fail({name, ": write bursts still expected"});
    if (rret_exp.size() != 0) fail({name, ": read returns still expected"});
    wbeat_exp.delete();
    rret_exp.delete();
  endtask

  task automatic info_write(bit write, int entry, logic [2:0] port, logic [5:0] slot,
                            logic [33:0] addr);
    @(posedge clk);
    #2;
    info_wr_en    = 1'b1;
    info_wr_write = write;
    info_wr_entry = entry[5:0];
    info_wr_port  = port;
    info_wr_slot  = slot;
    info_wr_addr  = addr;
    @(posedge clk);
    #2;
    info_wr_en = 1'b0;
  endtask

  // New line into the buffer at a planned clock
  function automatic void plan_wdb(int when, int slot, line_t data, lmask_t mask);
    wdb_plan_t w;
    w.slot = slot[5:0];
    w.data = data;
    w.mask = mask;
    wdb_plan[when] = w;
    model_data[slot] = data;
    model_mask[slot] = mask;
    model_poison[slot] = 0;
  endfunction

  function automatic void plan_slot(int when, logic [3:0] cmd, int phase, bit rank, logic [2:0] src,
                                    logic [6:0] tag);
    slot_plan_t s;
    s.cmd = cmd;
    s.phase = phase[1:0];
    s.rank = rank;
    s.src = src;
    s.tag = tag;
    slot_plan[when] = s;
  endfunction

  // Write CRC reference: a serial LFSR for x^8 + x^2 + x + 1 over each
  // device's code word, DQk of transfer b first-in order 8k+b from the top,
  // DM_n/DBI_n last and high when both are off.
  function automatic logic [7:0] serial_crc(logic [71:0] word);
    /* verilator no_inline_task */
    logic [7:0] state = 8'h00;
    for (int index = 71; index >= 0; index--) begin
      logic feedback = state[7] ^ word[index];
      state = {state[6:0], 1'b0} ^ (feedback ? 8'h07 : 8'h00);
    end
    return state;
  endfunction

  function automatic void add_crc(inout wbeat_exp_t e);
    bit pins_on = cfg_feat[`SCD_FEAT_DM] || cfg_feat[`SCD_FEAT_WDBI];
    e.bl10 = cfg_feat[`SCD_FEAT_WCRC];
    e.tail = '1;
    for (int lane = 0; lane < 9; lane++) begin
      logic [71:0] word;
      for (int beat = 0; beat < 8; beat++) begin
        for (int dq = 0; dq < 8; dq++) word[8*dq+beat] = e.data[(beat*9+lane)*8+dq];
        word[64+beat] = pins_on ? e.mask_n[beat*9+lane] : 1'b1;
      end
      e.tail[lane*8+:8] = serial_crc(word);
    end
  endfunction

  // Outgoing write of a buffer slot with its expected burst
  function automatic void plan_write(int when, int slot, int phase);
    wbeat_exp_t e;
    plan_slot(when, ($urandom_range(1) != 0) ? `SCD_CMD_WR : `SCD_CMD_WRA, phase, 0, `SCD_SRC_SCHED,
              {1'b1, slot[5:0]});
    e.when  = when + `SCD_WBEAT_LAT;
    e.phase = phase[1:0];
    write_burst(model_data[slot], model_mask[slot], model_poison[slot], cfg_feat[`SCD_FEAT_ECC],
                cfg_feat[`SCD_FEAT_DM], cfg_feat[`SCD_FEAT_WDBI], e.data, e.mask_n);
    add_crc(e);
    wbeat_exp.push_back(e);
  endfunction

  // Expected arrival clock of a read, from the read data timing rule
  function automatic int arrival(int when, int phase, bit rank);
    int rd_lat = rank ? RD_LAT_R1 : RD_LAT_R0;
    int first_ck = 4 * (when + 1) + phase + rd_lat;
    return (first_ck + 3) / 4 + 1;
  endfunction

  // Earliest release: a burst that starts in phase 0 ends in phase 3 and
  // waits one clock, until the CK behind it has been checked.
  function automatic int released(int when, int phase, bit rank);
    int rd_lat = rank ? RD_LAT_R1 : RD_LAT_R0;
    int first_ck = 4 * (when + 1) + phase + rd_lat;
    return arrival(when, phase, rank) + ((first_ck % 4 == 0) ? 1 : 0);
  endfunction

  // Read return clock of a line whose first word is at DFI CK ck, with no
  // parity window: one clock after the walk, and one more from phase 3
  function automatic int line_released(int ck);
    return (ck + 3) / 4 + 2 + ((ck % 4 == 0) ? 1 : 0);
  endfunction

  // Every line of a run of back-to-back bursts returns once the last burst
  // could return on its own (ck is the first CK of that burst), and lines
  // return in order, one per clock
  int rret_last = 0;
  function automatic int rret_at(int ck);
    int at = line_released(ck);
    if (at <= rret_last) at = rret_last + 1;
    rret_last = at;
    return at;
  endfunction

  // First DFI CK of a read's burst
  function automatic int first_ck(int when, int phase, bit rank);
    return 4 * (when + 1) + phase + (rank ? RD_LAT_R1 : RD_LAT_R0);
  endfunction

  // One DFI word of CK ck, seen by the data path one clock after the DFI
  function automatic void plan_word(int ck, logic [143:0] data, logic [17:0] dbi_n);
    line_plan_t l;
    int when = ck / 4 + 1;
    int phase = ck % 4;
    if (line_plan.exists(when)) begin
      l = line_plan[when];
    end else begin
      l.valid = '0;
      l.data  = '0;
      l.dbi_n = '1;
    end
    l.valid[phase] = 1'b1;
    l.data[phase*144+:144] = data;
    l.dbi_n[phase*18+:18] = dbi_n;
    line_plan[when] = l;
  endfunction

  // A burst from CK ck, with words left out by the skip mask
  function automatic void plan_line(int ck, line_t line, burst_t flips, logic [3:0] skip = '0);
    burst_t data;
    bmask_t dbi_n;
    read_burst(line, flips, cfg_feat[`SCD_FEAT_ECC], cfg_feat[`SCD_FEAT_RDBI], data, dbi_n);
    for (int word = 0; word < 4; word++)
      if (!skip[word]) plan_word(ck + word, data[word*144+:144], dbi_n[word*18+:18]);
  endfunction

  function automatic void expect_rret(int when, logic [2:0] port, logic [5:0] slot, int entry,
                                      line_t data, bit poison);
    rret_exp_t e;
    e.when   = when;
    e.port   = port;
    e.slot   = slot;
    e.entry  = entry[5:0];
    e.data   = data;
    e.poison = poison;
    rret_exp.push_back(e);
  endfunction

  function automatic burst_t flip_bits(int count);
    /* verilator no_inline_task */
    burst_t flips = '0;
    int beat = $urandom_range(7);
    int first = $urandom_range(71);
    flips[beat*72+first] = 1'b1;
    if (count > 1) begin
      int second = (first + 1 + $urandom_range(70)) % 72;
      flips[beat*72+second] = 1'b1;
    end
    return flips;
  endfunction

  // Line the decoder delivers for a burst with flips
  function automatic line_t decoded_line(line_t line, burst_t flips);
    line_t result;
    for (int beat = 0; beat < 8; beat++) begin
      logic [71:0] word = {encode(line[beat*64+:64]), line[beat*64+:64]};
      decode_t d;
      word ^= flips[beat*72+:72];
      d = decode(word[63:0], word[71:64]);
      result[beat*64+:64] = d.data;
    end
    return result;
  endfunction

  function automatic int flip_beat(burst_t flips);
    /* verilator no_inline_task */
    for (int b = 0; b < 8; b++) if (flips[b*72+:72] != '0) return b;
    return -1;
  endfunction

  task automatic forward(int rd_entry, int wr_entry, output int accepted);
    fwd_valid    = 1'b1;
    fwd_rd_entry = rd_entry[5:0];
    fwd_wr_entry = wr_entry[5:0];
    @(negedge clk);
    while (!fwd_ready) @(negedge clk);
    accepted = cyc;
    @(posedge clk);
    #2;
    fwd_valid = 1'b0;
  endtask

  task automatic wait_rmw(int entry, bit keep, string name);
    int limit = cyc + 100;
    while ((rmw_seen_entry.size() == 0) && (cyc < limit)) step();
    if (rmw_seen_entry.size() == 0) begin
      fail({name, ": no rmw_done"});
    end else begin
      int seen_entry = rmw_seen_entry.pop_front();
      bit seen_keep = rmw_seen_keep.pop_front();
      if (seen_entry != entry)
        fail($sformatf("%s: rmw_done entry %0d, expected %0d", name, seen_entry, entry));
      if (seen_keep != keep) fail($sformatf("%s: rmw_done keep %0d", name, seen_keep));
    end
  endtask

  // ==========================================================================
  // Leaf tests
  // ==========================================================================
  task automatic test_secded();
    logic [63:0] words[$];
    words.push_back(64'd0);
    words.push_back('1);
    for (int n = 0; n < 200; n++) words.push_back({$urandom(), $urandom()});

    foreach (words[n]) begin
      logic [7:0] code = encode(words[n]);
      enc_data = words[n];
      #1;
      if (enc_check !== code)
        fail($sformatf("encode %016h: %02h, model %02h", words[n], enc_check, code));
      dec_data  = words[n];
      dec_check = code;
      #1;
      if (dec_single || dec_double || (dec_data_out !== words[n]) || (dec_syndrome != 0))
        fail("clean word flagged");
    end

    // Every single-bit error on random words
    for (int n = 0; n < 20; n++) begin
      logic [71:0] word = {encode(words[n]), words[n]};
      for (int k = 0; k < 72; k++) begin
        logic [71:0] bad = word ^ (72'd1 << k);
        decode_t expect_decode = decode(bad[63:0], bad[71:64]);
        dec_data  = bad[63:0];
        dec_check = bad[71:64];
        #1;
        if (!dec_single || dec_double) fail($sformatf("single error at bit %0d not flagged", k));
        if (dec_data_out !== words[n]) fail($sformatf("single error at bit %0d not corrected", k));
        if (dec_syndrome != expect_decode.syndrome) fail("single error syndrome");
        if (expect_decode.data !== words[n]) fail("model did not correct");
      end
    end

    // Every double-bit error pair on a few words
    for (int n = 0; n < 4; n++) begin
      logic [71:0] word = {encode(words[n+20]), words[n+20]};
      for (int a = 0; a < 72; a++) begin
        for (int b = a + 1; b < 72; b++) begin
          logic [71:0] bad = word ^ (72'd1 << a) ^ (72'd1 << b);
          decode_t expect_decode = decode(bad[63:0], bad[71:64]);
          dec_data  = bad[63:0];
          dec_check = bad[71:64];
          #1;
          if (!dec_double || dec_single) fail($sformatf("double error %0d,%0d not flagged", a, b));
          if (!expect_decode.double) fail("model missed a double error");
          if (dec_syndrome != expect_decode.syndrome) fail("double error syndrome");
        end
      end
    end
    $display("secded: encoder and decoder checked");
  endtask

  task automatic test_dbi();
    // The reference document's write DBI example
    dbi_enable = 1'b1;
    dbi_data   = 8'b0000_0010;
    #1;
    if ((dbi_data_out != 8'b1111_1101) || (dbi_n != 1'b0)) fail("DBI example 0000 0010");

    for (int v = 0; v < 256; v++) begin
      for (int en = 0; en < 2; en++) begin
        logic [8:0] coded = dbi_encode(v[7:0], en != 0);
        dbi_enable = en[0];
        dbi_data   = v[7:0];
        #1;
        if ({dbi_n, dbi_data_out} != coded) fail($sformatf("DBI byte %02h enable %0d", v, en));
        if ((dbi_data_out ^ {8{!dbi_n}}) != v[7:0]) fail("DBI round trip");
      end
    end
    $display("dbi: example and all bytes checked");
  endtask

  // ==========================================================================
  // Write path
  // ==========================================================================
  task automatic test_write_path(bit wdbi, bit dm);
    int base;
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_ECC] = 1'b1;
    cfg_feat[`SCD_FEAT_WDBI] = wdbi;
    cfg_feat[`SCD_FEAT_DM] = dm;
    @(posedge clk);
    base = cyc + 2;
    for (int s = 0; s < 16; s++) plan_wdb(base + s, s, random_line(), '1);

    // One write per clock, random phases, then random gaps
    for (int s = 0; s < 16; s++) plan_write(base + 20 + s, s, $urandom_range(3));
    for (int s = 0; s < 16; s++) plan_write(base + 40 + 2 * s, 15 - s, $urandom_range(3));
    wait_until(base + 80);
    drain($sformatf("write path wdbi=%0d dm=%0d", wdbi, dm));
    $display("write: latency, phase, ECC, DBI %0d and DM %0d checked", wdbi, dm);
  endtask

  task automatic test_pda();
    int base;
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_ECC] = 1'b1;
    cfg_feat[`SCD_FEAT_WDBI] = 1'b1;
    for (int n = 0; n < 4; n++) begin
      wbeat_exp_t e;
      logic [8:0] lanes = $urandom();
      pda_mask = lanes;
      @(posedge clk);
      base = cyc + 2;
      plan_slot(base, `SCD_CMD_MRS, n, 0, `SCD_SRC_INIT, 7'b000_0001);
      e.when   = base + `SCD_WBEAT_LAT;
      e.phase  = n[1:0];
      e.mask_n = '1;
      for (int beat = 0; beat < 8; beat++)
      for (int lane = 0; lane < 9; lane++) e.data[(beat*9+lane)*8+:8] = lanes[lane] ? 8'hfe : 8'hff;
      add_crc(e);
      wbeat_exp.push_back(e);
      // An MRS without the PDA bit makes no burst
      plan_slot(base + 1, `SCD_CMD_MRS, 0, 0, `SCD_SRC_INIT, 7'b000_0000);
      wait_until(base + 6);
    end
    drain("pda");
    $display("pda: bursts checked");
  endtask

  // ==========================================================================
  // Read path
  // ==========================================================================
  task automatic test_read_match();
    int base;
    int when;
    int ck[8];
    int errors_before;
    line_t lines[16];
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_ECC] = 1'b1;
    cfg_feat[`SCD_FEAT_RDBI] = 1'b1;
    for (int e = 0; e < 16; e++) begin
      lines[e] = random_line();
      info_write(0, e, e % 4, 6'd63 - e[5:0], {$urandom(), 2'b01});
    end

    // On time, back to back, both ranks
    @(posedge clk);
    base = cyc + 2;
    timing_err_count = 0;
    for (int e = 0; e < 8; e++) begin
      // Back-to-back reads keep tCCD_S, so the phase never decreases
      int phase = (e < 4) ? e : 3;
      bit rank = e[2];
      when = base + e;
      ck[e] = first_ck(when, phase, rank);
      plan_slot(when, ($urandom_range(1) != 0) ? `SCD_CMD_RD : `SCD_CMD_RDA, phase, rank,
                `SCD_SRC_SCHED, {1'b0, e[5:0]});
      plan_line(ck[e], lines[e], '0);
    end
    for (int e = 0; e < 8; e++) begin
      int last = e;
      while ((last < 7) && (ck[last+1] == ck[last] + 4)) last++;
      expect_rret(rret_at(ck[last]), e % 4, 6'd63 - e[5:0], e, lines[e], 0);
    end
    wait_until(base + 40);
    drain("read on time");
    if (timing_err_count != 0) fail("timing error on on-time reads");

    // Late within tolerance, spaced reads
    timing_err_count = 0;
    @(posedge clk);
    base = cyc + 2;
    for (int e = 8; e < 11; e++) begin
      int late = e - 8;
      when = base + 4 * (e - 8);
      plan_slot(when, `SCD_CMD_RD, 1, 0, `SCD_SRC_SCHED, {1'b0, e[5:0]});
      plan_line(first_ck(when, 1, 0) + 4 * late, lines[e], '0);
      expect_rret(released(when, 1, 0) + late + 1, e % 4, 6'd63 - e[5:0], e, lines[e], 0);
    end
    wait_until(base + 40);
    drain("read late");
    if (timing_err_count != 0) fail("timing error on reads within tolerance");

    // Missing line: the fault discards the next read as well
    timing_err_count = 0;
    @(posedge clk);
    base = cyc + 2;
    plan_slot(base, `SCD_CMD_RD, 0, 0, `SCD_SRC_SCHED, {1'b0, 6'd11});
    plan_slot(base + 1, `SCD_CMD_RD, 0, 0, `SCD_SRC_SCHED, {1'b0, 6'd12});
    plan_line(first_ck(base + 1, 0, 0), lines[12], '0);
    wait_until(base + 40);
    drain("read missing");
    if (timing_err_count != 1) fail($sformatf("missing line: %0d timing errors", timing_err_count));
    quiet_pulse();

    // Line with no tag
    timing_err_count = 0;
    @(posedge clk);
    plan_line(4 * (cyc + 2), lines[0], '0);
    wait_cycles(10);
    if (timing_err_count != 1) fail($sformatf("extra line: %0d timing errors", timing_err_count));
    quiet_pulse();

    // Line too early: one fault, and the discarded tag expires silently
    timing_err_count = 0;
    @(posedge clk);
    base = cyc + 2;
    plan_slot(base, `SCD_CMD_RD, 2, 1, `SCD_SRC_SCHED, {1'b0, 6'd13});
    plan_line(first_ck(base, 2, 1) - 8, lines[13], '0);
    wait_until(base + 40);
    drain("read too early");
    if (timing_err_count != 1) fail($sformatf("early line: %0d timing errors", timing_err_count));
    quiet_pulse();

    // Line too late: the start window closes one CK before the first word
    timing_err_count = 0;
    @(posedge clk);
    base = cyc + 2;
    plan_slot(base, `SCD_CMD_RDA, 3, 0, `SCD_SRC_SCHED, {1'b0, 6'd13});
    plan_line(first_ck(base, 3, 0) + 4 * RD_TOL + 1, lines[13], '0);
    wait_until(base + 40);
    drain("read too late");
    if (timing_err_count != 1) fail($sformatf("late line: %0d timing errors", timing_err_count));
    quiet_pulse();

    // Single-bit and double-bit errors
    timing_err_count = 0;
    ce_count = 0;
    ue_count = 0;
    for (int n = 0; n < 6; n++) begin
      burst_t flips = flip_bits((n % 2) + 1);
      int e = 14 + (n % 2);
      @(posedge clk);
      base = cyc + 2;
      plan_slot(base, `SCD_CMD_RD, n % 4, 0, `SCD_SRC_SCHED, {1'b0, e[5:0]});
      plan_line(first_ck(base, n % 4, 0), lines[e], flips);
      expect_rret(released(base, n % 4, 0) + 1, e % 4, 6'd63 - e[5:0], e, decoded_line(
                  lines[e], flips), n % 2);
      wait_until(base + 20);
      drain("read ecc");
      if (last_log[`SCD_ECC_LOG_BEAT] != flip_beat(flips)) fail("ecc log beat");
      if (last_log[`SCD_ECC_LOG_UE] != (n % 2)) fail("ecc log UE flag");
      if (last_ecc_src != 2'd0) fail("ecc source of a read");
      begin
        logic [71:0] word = {
          encode(lines[e][flip_beat(flips)*64+:64]), lines[e][flip_beat(flips)*64+:64]
        };
        decode_t d;
        word ^= flips[flip_beat(flips)*72+:72];
        d = decode(word[63:0], word[71:64]);
        if (last_log[`SCD_ECC_LOG_SYND] != d.syndrome) fail("ecc log syndrome");
      end
    end
    if ((ce_count != 3) || (ue_count != 3))
      fail($sformatf("ecc counts ce %0d ue %0d", ce_count, ue_count));
    if (timing_err_count != 0) fail("timing error on ecc reads");
    $display("read: matching, tolerance, missing, extra and ecc checked");
  endtask

  // ==========================================================================
  // Read faults, discard, failed reads and release
  // ==========================================================================
  localparam logic [1:0] RDF_MISSING = `SCD_RDF_MISSING;
  localparam logic [1:0] RDF_LATE = `SCD_RDF_LATE;
  localparam logic [1:0] RDF_SPURIOUS = `SCD_RDF_SPURIOUS;
  localparam logic [1:0] RDF_GAP = `SCD_RDF_GAP;

  // The error unit's quiet time, one clock long
  task automatic quiet_pulse();
    @(posedge clk);
    #2;
    rd_quiet = 1'b1;
    @(posedge clk);
    #2;
    rd_quiet = 1'b0;
  endtask

  task automatic check_fault(string name, int count, logic [1:0] kind, logic [6:0] tag,
                             logic [2:0] src = `SCD_SRC_SCHED);
    if (fault_seen.size() != count) begin
      fail($sformatf("%s: %0d faults, expected %0d", name, fault_seen.size(), count));
    end else if (count != 0) begin
      if (fault_seen[0].kind != kind)
        fail($sformatf("%s: fault kind %0d, expected %0d", name, fault_seen[0].kind, kind));
      if (fault_seen[0].tag != tag)
        fail($sformatf("%s: fault tag %0d, expected %0d", name, fault_seen[0].tag, tag));
      if (kind != RDF_SPURIOUS && fault_seen[0].src != src)
        fail($sformatf("%s: fault source %0d, expected %0d", name, fault_seen[0].src, src));
    end
    fault_seen.delete();
    timing_err_count = 0;
  endtask

  task automatic wait_idle(string name);
    int limit = cyc + 200;
    while (rd_inflight && (cyc < limit)) step();
    if (rd_inflight) fail({name, ": rd_inflight stays high"});
  endtask

  task automatic discard_event(bit all, logic [11:0] since);
    @(posedge clk);
    #2;
    rd_discard_valid = 1'b1;
    rd_discard_all   = all;
    rd_discard_since = since;
    @(posedge clk);
    #2;
    rd_discard_valid = 1'b0;
    rd_discard_all   = 1'b0;
  endtask

  task automatic fail_event(logic [6:0] tag);
    @(posedge clk);
    #2;
    rd_fail_valid = 1'b1;
    rd_fail_tag   = tag;
    @(posedge clk);
    #2;
    rd_fail_valid = 1'b0;
  endtask

  task automatic test_read_faults();
    int base;
    int fault_clock;
    int positions[3] = '{0, 2, 3};
    line_t lines[16];
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_ECC] = 1'b1;
    cfg_feat[`SCD_FEAT_RDBI] = 1'b1;
    fault_seen.delete();
    for (int e = 0; e < 16; e++) begin
      lines[e] = random_line();
      info_write(0, e, e % 4, 6'd40 + e[5:0], {$urandom(), 2'b11});
    end

    // One word dropped inside a seamless run of sixteen reads. A lost first
    // word looks like a late start until the next read falls due.
    foreach (positions[n]) begin
      @(posedge clk);
      base = cyc + 2;
      // The walk sees the loss at the missing word, or for a lost first word
      // when line 7 falls due. A lost word inside a burst leaves the run
      // open, so no line of it is delivered. A lost first word ends the run
      // of lines 0 to 5, which are released from then until the fault.
      fault_clock = (first_ck(base + 6, 0, 0) + ((positions[n] == 0) ? 4 : positions[n])) / 4 + 1;
      for (int r = 0; r < 16; r++) begin
        int at;
        plan_slot(base + r, `SCD_CMD_RD, 0, 0, `SCD_SRC_SCHED, {1'b0, r[5:0]});
        plan_line(first_ck(base + r, 0, 0), lines[r], '0, (r == 6) ? (4'b0001 << positions[n]) : 4'b0000);
        if ((r < 6) && (positions[n] == 0)) begin
          at = rret_at(first_ck(base + 5, 0, 0));
          if (at <= fault_clock) expect_rret(at, r % 4, 6'd40 + r[5:0], r, lines[r], 0);
        end
      end
      wait_until(base + 40);
      drain($sformatf("drop at word %0d", positions[n]));
      check_fault($sformatf("drop at word %0d", positions[n]), 1, RDF_GAP, 7'd6);
      wait_idle("drop");
      quiet_pulse();
    end

    // Reads A, B, C and D in consecutive clocks, A's second word lost
    @(posedge clk);
    base = cyc + 2;
    for (int r = 0; r < 4; r++) begin
      plan_slot(base + r, `SCD_CMD_RDA, r, 1, `SCD_SRC_SCHED, {1'b0, r[5:0] + 6'd8});
      plan_line(first_ck(base + r, r, 1), lines[r+8], '0, (r == 0) ? 4'b0010 : 4'b0000);
    end
    wait_until(base + 40);
    drain("read A lost");
    check_fault("read A lost", 1, RDF_GAP, 7'd8);
    wait_idle("read A lost");
    quiet_pulse();

    // Late burst: the start window closes before the first word
    @(posedge clk);
    base = cyc + 2;
    plan_slot(base, `SCD_CMD_RD, 2, 0, `SCD_SRC_SCHED, {1'b0, 6'd12});
    plan_line(first_ck(base, 2, 0) + 4 * RD_TOL + 1, lines[12], '0);
    wait_until(base + 40);
    drain("late burst");
    check_fault("late burst", 1, RDF_MISSING, 7'd12);
    quiet_pulse();

    // Late word: a word of an earlier read before the next read's window
    @(posedge clk);
    base = cyc + 2;
    plan_slot(base, `SCD_CMD_RD, 0, 0, `SCD_SRC_SCHED, {1'b0, 6'd13});
    plan_slot(base + 6, `SCD_CMD_RD, 0, 0, `SCD_SRC_SCHED, {1'b0, 6'd14});
    plan_line(first_ck(base, 0, 0), lines[13], '0);
    plan_word(first_ck(base, 0, 0) + 10, '0, '1);
    plan_line(first_ck(base + 6, 0, 0), lines[14], '0);
    expect_rret(released(base, 0, 0) + 1, 1, 6'd53, 13, lines[13], 0);
    wait_until(base + 40);
    drain("late word");
    check_fault("late word", 1, RDF_LATE, 7'd14);
    quiet_pulse();

    // Spurious word, reported and then dropped under rd_quiet
    @(posedge clk);
    plan_word(4 * (cyc + 2) + 1, '1, '1);
    wait_cycles(10);
    check_fault("spurious", 1, RDF_SPURIOUS, 7'd0);
    quiet_pulse();
    @(posedge clk);
    #2;
    rd_quiet = 1'b1;
    plan_word(4 * (cyc + 2) + 3, '1, '1);
    wait_cycles(10);
    rd_quiet = 1'b0;
    check_fault("spurious under rd_quiet", 0, RDF_MISSING, 7'd0);

    // Seamless reads after recovery are delivered again
    @(posedge clk);
    base = cyc + 2;
    for (int r = 0; r < 4; r++) begin
      plan_slot(base + r, `SCD_CMD_RD, 3, 0, `SCD_SRC_SCHED, {1'b0, r[5:0]});
      plan_line(first_ck(base + r, 3, 0), lines[r], '0);
      expect_rret(rret_at(first_ck(base + 3, 3, 0)), r % 4, 6'd40 + r[5:0], r, lines[r], 0);
    end
    wait_until(base + 40);
    drain("after recovery");
    check_fault("after recovery", 0, RDF_MISSING, 7'd0);
    $display("read faults: dropped words, lost head, late, spurious and rd_quiet checked");
  endtask

  // Two reads whose bursts meet: the first burst starts late CK into its
  // start window and the second on its first CK (shape 0), one CK apart
  // (shape 1), or both one CK later behind a stray word on the first burst's
  // first CK (shape 2). A late burst directly followed by the next one is a
  // GAP of the late read. Back-to-back lines wait for the burst behind them,
  // so the word after the second burst drops both shifted lines.
  task automatic test_read_late_adjacent();
    int base;
    int gap;
    int ck[2];
    int when[2];
    bit keep;
    string name;
    line_t lines[2];
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_ECC] = 1'b1;
    fault_seen.delete();
    timing_err_count = 0;
    for (int e = 0; e < 2; e++) begin
      lines[e] = random_line();
      info_write(0, 44 + e, e + 1, 6'd44 + e[5:0], {$urandom(), 2'b00});
    end

    for (int shape = 0; shape < 3; shape++)
      for (int late = 0; late <= 4 * RD_TOL; late++) begin
        @(posedge clk);
        base = cyc + 2;
        gap = 4 + late + ((shape == 1) ? 1 : 0);
        when[0] = base;
        when[1] = base + gap / 4;
        plan_slot(when[0], `SCD_CMD_RD, 0, 0, `SCD_SRC_SCHED, 7'd44);
        plan_slot(when[1], `SCD_CMD_RD, gap % 4, 0, `SCD_SRC_SCHED, 7'd45);
        ck[0] = first_ck(when[0], 0, 0) + late;
        ck[1] = first_ck(when[1], gap % 4, 0);
        keep = (shape == 1) || ((shape == 0) && (late == 0));
        name = $sformatf("shape %0d, late %0d CK", shape, late);
        if (shape == 2) plan_word(ck[0], '1, '1);
        for (int r = 0; r < 2; r++) begin
          plan_line(ck[r] + ((shape == 2) ? 1 : 0), lines[r], '0);
          if (keep)
            expect_rret(rret_at((gap == 4) ? ck[1] : ck[r]), r + 1, 6'd44 + r[5:0], 44 + r, lines[r], 0);
        end
        wait_until(base + 40);
        drain(name);
        if (keep) begin
          check_fault(name, 0, RDF_MISSING, 7'd0);
        end else begin
          if (late == 0) check_fault(name, 1, RDF_SPURIOUS, 7'd0);
          else check_fault(name, 1, RDF_GAP, 7'd44);
          wait_idle(name);
          quiet_pulse();
        end
      end
    $display("read faults: late, adjacent and shifted bursts of two reads checked");
  endtask

  // A run of back-to-back reads, each burst one CK late behind a stray word
  // on the first CK of the first read, matches an on-time run up to its last
  // word. The word in the CK after the run is LATE of the read behind it, or
  // SPURIOUS with no read open, and no line of the run is delivered.
  task automatic test_read_shifted_run();
    int base;
    int reads;
    bit behind;
    string name;
    line_t lines[6];
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_ECC] = 1'b1;
    fault_seen.delete();
    timing_err_count = 0;
    for (int e = 0; e < 6; e++) begin
      lines[e] = random_line();
      info_write(0, 56 + e, e % 4, 6'd56 + e[5:0], {$urandom(), 2'b01});
    end

    for (int shape = 0; shape < 4; shape++) begin
      reads  = (shape < 2) ? 3 : 5;
      behind = (shape % 2) == 0;
      name   = $sformatf("shifted run of %0d, read behind %0d", reads, behind);
      @(posedge clk);
      base = cyc + 2;
      plan_word(first_ck(base, 0, 0), '1, '1);
      for (int r = 0; r < reads; r++) begin
        plan_slot(base + r, `SCD_CMD_RD, 0, 0, `SCD_SRC_SCHED, {1'b0, 6'd56 + r[5:0]});
        plan_line(first_ck(base + r, 0, 0) + 1, lines[r], '0);
      end
      if (behind) plan_slot(base + reads + 1, `SCD_CMD_RD, 2, 0, `SCD_SRC_SCHED, {1'b0, 6'd61});
      wait_until(base + 60);
      drain(name);
      if (behind) check_fault(name, 1, RDF_LATE, 7'd61);
      else check_fault(name, 1, RDF_SPURIOUS, 7'd0);
      wait_idle(name);
      quiet_pulse();
    end
    $display("read faults: shifted runs of three and five reads checked");
  endtask

  task automatic test_read_discard();
    int base;
    logic [11:0] since;
    line_t lines[4];
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_ECC] = 1'b1;
    fault_seen.delete();
    for (int e = 0; e < 4; e++) begin
      lines[e] = random_line();
      info_write(0, 20 + e, e, 6'd20 + e[5:0], {$urandom(), 2'b01});
    end

    // By time: the first read is kept, the later two are discarded
    @(posedge clk);
    base = cyc + 2;
    for (int r = 0; r < 3; r++) begin
      plan_slot(base + 4 * r, `SCD_CMD_RD, 1, 0, `SCD_SRC_SCHED, {1'b0, 6'd20 + r[5:0]});
      plan_line(first_ck(base + 4 * r, 1, 0), lines[r], '0);
    end
    expect_rret(released(base, 1, 0) + 1, 0, 6'd20, 20, lines[0], 0);
    wait_until(base + 10);
    since = err_now - 12'd6;
    discard_event(0, since);
    wait_until(base + 40);
    drain("discard since");
    check_fault("discard since", 0, RDF_MISSING, 7'd0);
    wait_idle("discard since");

    // By time, in the clock in which the kept head completes
    // The discard hits the next read only. Its burst comes two CK early,
    // so two of its words fall in that clock behind an empty CK, before its
    // first CK, and the burst breaks off after two words in its window.
    @(posedge clk);
    base = cyc + 2;
    plan_slot(base, `SCD_CMD_RD, 1, 0, `SCD_SRC_SCHED, {1'b0, 6'd20});
    plan_slot(base + 2, `SCD_CMD_RD, 0, 0, `SCD_SRC_SCHED, {1'b0, 6'd21});
    plan_line(first_ck(base, 1, 0), lines[0], '0);
    plan_line(first_ck(base + 2, 0, 0) - 2, lines[1], '0);
    expect_rret(line_released(first_ck(base, 1, 0)), 0, 6'd20, 20, lines[0], 0);
    wait_until(base + 2);
    since = err_now;
    wait_until((first_ck(base, 1, 0) + 3) / 4);
    discard_event(0, since);
    wait_until(base + 40);
    drain("discard since, head completing");
    check_fault("discard since, head completing", 0, RDF_MISSING, 7'd0);
    wait_idle("discard since, head completing");

    // Every outstanding read
    @(posedge clk);
    base = cyc + 2;
    plan_slot(base, `SCD_CMD_RD, 0, 1, `SCD_SRC_SCHED, {1'b0, 6'd23});
    plan_line(first_ck(base, 0, 1), lines[3], '0);
    wait_until(base + 3);
    discard_event(1, '0);
    wait_until(base + 40);
    drain("discard all");
    check_fault("discard all", 0, RDF_MISSING, 7'd0);
    wait_idle("discard all");
    $display("read discard: by time, by time as the head completes, and all checked");
  endtask

  task automatic test_read_release();
    int base;
    int par_win;
    line_t lines[4];
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_ECC] = 1'b1;
    fault_seen.delete();
    for (int e = 0; e < 4; e++) begin
      lines[e] = random_line();
      info_write(0, 24 + e, e, 6'd24 + e[5:0], {$urandom(), 2'b10});
    end

    // Lines wait for issue time plus the parity window, short and long
    foreach (lines[n]) begin
      par_win = (n == 0) ? 5 : 14 + 3 * n;
      cfg_err[`SCD_ERR_PAR_WIN] = par_win[7:0];
      @(posedge clk);
      base = cyc + 2;
      for (int r = 0; r < 4; r++) begin
        int ready = base + r + par_win + 1;
        int arrive = rret_at(first_ck(base + 3, 0, 0));
        if (arrive < ready) rret_last = ready;
        plan_slot(base + r, `SCD_CMD_RD, 0, 0, `SCD_SRC_SCHED, {1'b0, 6'd24 + r[5:0]});
        plan_line(first_ck(base + r, 0, 0), lines[r], '0);
        expect_rret(rret_last, r, 6'd24 + r[5:0], 24 + r, lines[r], 0);
      end
      wait_until(base + 60);
      drain($sformatf("parity window %0d", par_win));
    end

    // A line waiting for its window is still discarded
    cfg_err[`SCD_ERR_PAR_WIN] = 8'd30;
    @(posedge clk);
    base = cyc + 2;
    plan_slot(base, `SCD_CMD_RD, 0, 0, `SCD_SRC_SCHED, {1'b0, 6'd24});
    plan_line(first_ck(base, 0, 0), lines[0], '0);
    wait_until(arrival(base, 0, 0) + 3);
    discard_event(1, '0);
    wait_until(base + 60);
    drain("discard while held");
    wait_idle("discard while held");
    check_fault("release", 0, RDF_MISSING, 7'd0);

    // A run of twenty lines overflows the sixteen places of the release
    // queue: the seventeenth is reported and every read is discarded. The
    // bank unit places no such run, so the checkers' queue bound is off.
    u_dut.u_tag.u_scd_datapath_tag_checker.run_bound_on = 1'b0;
    u_min.u_tag.u_scd_datapath_tag_checker.run_bound_on = 1'b0;
    @(posedge clk);
    base = cyc + 2;
    for (int r = 0; r < 20; r++) begin
      plan_slot(base + r, `SCD_CMD_RD, 0, 0, `SCD_SRC_SCHED, {1'b0, 6'd24 + r[5:0] % 6'd4});
      plan_line(first_ck(base + r, 0, 0), lines[r%4], '0);
    end
    wait_until(base + 60);
    drain("release queue full");
    wait_idle("release queue full");
    check_fault("release queue full", 1, RDF_LATE, 7'd24);
    quiet_pulse();
    u_dut.u_tag.u_scd_datapath_tag_checker.run_bound_on = 1'b1;
    u_min.u_tag.u_scd_datapath_tag_checker.run_bound_on = 1'b1;
    cfg_err = '0;
    $display("read release: parity window and held discard checked");
  endtask

  // ==========================================================================
  // Record room under a long round trip
  // ==========================================================================
  // The testbench places reads as the bank unit does: one per clock in runs
  // of SCD_RD_RUN, held in the clock after rd_tag_full, and after rd_tag_one
  // with a read placed in that clock or the one before. At an RDLAT of
  // 120 CK more reads would be open than there are records, so the hold must
  // engage, and every line must still return its own data in order with no
  // fault. The hold may leave one record unused.
  localparam int LONG_RDLAT = 120;
  localparam int TAG_RECORDS = 32;

  task automatic test_read_records();
    int reads = 0;
    int placed = 0;
    int run = 0;
    int open_reads = 0;
    int most_open = 0;
    int held = 0;
    int limit;
    bit placed_last = 0;
    bit hold = 0;
    line_t lines[64];
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_ECC] = 1'b1;
    cfg_err[`SCD_ERR_PAR_WIN] = 8'd11;
    cfg_dfi[`SCD_DFI_RDLAT_R0] = LONG_RDLAT[7:0];
    fault_seen.delete();
    for (int e = 0; e < 64; e++) begin
      lines[e] = random_line();
      info_write(0, e, e % 4, e[5:0], {$urandom(), 2'b11});
    end

    reads = 160;
    limit = cyc + 3000;
    while (((placed < reads) || (rret_exp.size() != 0)) && (cyc < limit)) begin
      bit place = (placed < reads) && !hold && (run < `SCD_RD_RUN);
      if (rret_valid) open_reads--;
      if (hold && (placed < reads)) held++;
      if (place) begin
        int entry = placed % 64;
        int ck = 4 * (cyc + 2) + LONG_RDLAT;
        plan_slot(cyc + 1, `SCD_CMD_RD, 0, 0, `SCD_SRC_SCHED, {1'b0, entry[5:0]});
        plan_line(ck, lines[entry], '0);
        expect_rret(-1, entry % 4, entry[5:0], entry, lines[entry], 0);
        placed++;
        run++;
        open_reads++;
      end else begin
        run = 0;
      end
      if (open_reads > most_open) most_open = open_reads;
      hold = rd_tag_full || (rd_tag_one && (place || placed_last));
      placed_last = place;
      step();
    end
    wait_cycles(4);
    if (rret_exp.size() != 0) fail($sformatf("record room: %0d lines missing", rret_exp.size()));
    rret_exp.delete();
    check_fault("record room", 0, RDF_MISSING, 7'd0);
    if (held == 0) fail("record room: placement was never held");
    if (most_open > TAG_RECORDS)
      fail($sformatf("record room: %0d reads open at once", most_open));
    if (most_open < TAG_RECORDS - 1)
      fail($sformatf("record room: at most %0d of %0d records used", most_open, TAG_RECORDS));
    wait_idle("record room");
    cfg_dfi[`SCD_DFI_RDLAT_R0] = RD_LAT_R0;
    cfg_err = '0;
    $display("read records: %0d reads, %0d clocks held, %0d open at most", placed, held,
             most_open);
  endtask

  task automatic test_read_fail();
    int base;
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_ECC] = 1'b1;
    ce_count = 0;
    ue_count = 0;

    // A read entry returns a poisoned line
    info_write(0, 33, 2, 6'd9, 34'h55);
    fail_event({1'b0, 6'd33});
    expect_rret(-1, 2, 6'd9, 33, '0, 1);
    wait_cycles(6);
    drain("rd_fail read");

    // A read-modify-write merges as uncorrectable, a scrub keeps nothing
    info_write(1, 26, 1, 0, 34'h66);
    info_write(1, 27, PORT_SCRUB, 0, 34'h77);
    @(posedge clk);
    base = cyc + 2;
    plan_wdb(base, 26, random_line(), random_mask());
    plan_wdb(base + 1, 27, '0, '0);
    wait_until(base + 3);
    fail_event({1'b1, 6'd26});
    wait_rmw(26, 1, "rd_fail rmw");
    model_data[26]   = merge('0, model_data[26], model_mask[26]);
    model_mask[26]   = '1;
    model_poison[26] = 1;
    fail_event({1'b1, 6'd27});
    wait_rmw(27, 0, "rd_fail scrub");
    @(posedge clk);
    base = cyc + 2;
    plan_write(base, 26, 1);
    wait_until(base + 4);
    drain("rd_fail rmw write");
    if ((ce_count != 0) || (ue_count != 0)) fail("rd_fail raised an ECC event");
    $display("read fail: read, rmw and scrub checked");
  endtask

  // ==========================================================================
  // Failure report near the line of a flushed read
  // ==========================================================================
  // The scheduler can report a flushed read or merge read as failed just
  // before or after its line returns. The line is released so that its
  // return (rret_valid, or the merge hand-off) falls one clock before the
  // report, in its clock, or one or two clocks after it. In each case the
  // entry ends once, with its line, and the report is dropped.
  task automatic test_read_fail_race();
    int offsets[4] = '{-1, 0, 1, 2};
    int base;
    int returned;
    int report;
    line_t line;
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_ECC] = 1'b1;
    cfg_err = '0;
    ce_count = 0;
    ue_count = 0;

    foreach (offsets[n]) begin
      int read_entry = 44 + n;
      int rmw_entry = 36 + n;

      // Read entry
      info_write(0, read_entry, 1, 6'd40 + n[5:0], {$urandom(), 2'b01});
      line = random_line();
      @(posedge clk);
      base = cyc + 2;
      plan_slot(base, `SCD_CMD_RD, 0, 0, `SCD_SRC_SCHED, {1'b0, read_entry[5:0]});
      plan_line(first_ck(base, 0, 0), line, '0);
      returned = rret_at(first_ck(base, 0, 0));
      expect_rret(returned, 1, 6'd40 + n[5:0], read_entry, line, 0);
      report = returned - offsets[n];
      wait_until(report);
      rd_fail_valid = 1'b1;
      rd_fail_tag   = {1'b0, read_entry[5:0]};
      step();
      rd_fail_valid = 1'b0;
      wait_cycles(8);
      drain($sformatf("failure race, read, line %0d clocks after the report", offsets[n]));

      // Read-modify-write entry, merged with its line and not poisoned
      info_write(1, rmw_entry, 2, 0, {$urandom(), 2'b10});
      line = random_line();
      @(posedge clk);
      base = cyc + 2;
      plan_wdb(base, rmw_entry, random_line(), random_mask());
      plan_slot(base + 2, `SCD_CMD_RD, 0, 0, `SCD_SRC_SCHED, {1'b1, rmw_entry[5:0]});
      plan_line(first_ck(base + 2, 0, 0), line, '0);
      returned = rret_at(first_ck(base + 2, 0, 0));
      report = returned - offsets[n];
      wait_until(report);
      rd_fail_valid = 1'b1;
      rd_fail_tag   = {1'b1, rmw_entry[5:0]};
      step();
      rd_fail_valid = 1'b0;
      wait_rmw(rmw_entry, 1, $sformatf("failure race, rmw, line %0d clocks after the report",
                                       offsets[n]));
      wait_cycles(8);
      if (rmw_seen_entry.size() != 0) begin
        fail($sformatf("failure race, rmw, line %0d clocks after the report: %0d extra rmw_done",
                       offsets[n], rmw_seen_entry.size()));
        rmw_seen_entry.delete();
        rmw_seen_keep.delete();
      end
      write_merged(rmw_entry, line,
                   $sformatf("failure race, rmw write, line %0d clocks after the report", offsets[n]));
    end
    if ((ce_count != 0) || (ue_count != 0)) fail("failure race raised an ECC event");
    $display("read fail race: read and rmw with the line around the report checked");
  endtask

  // Merged line of a finished read-modify-write into the model, then its write
  task automatic write_merged(input int entry, input line_t line, input string what);
    int base;
    model_data[entry] = merge(line, model_data[entry], model_mask[entry]);
    model_mask[entry] = '1;
    model_poison[entry] = 0;
    @(posedge clk);
    base = cyc + 2;
    plan_write(base, entry, 0);
    wait_until(base + 4);
    drain(what);
  endtask

  // ==========================================================================
  // Outstanding reads from the slot bus on
  // ==========================================================================
  // The halt checks rd_inflight in the first clock of its freeze, while a
  // read placed in the clock before is on the slot bus. rd_inflight must be
  // high from that clock until the read's words have arrived, for a read and
  // a merge read in every phase.
  // rd_inflight low up to the slot clock, then high until the words are in
  task automatic check_inflight(input int base, input int words_in, input string what);
    wait_until(base - 1);
    if (rd_inflight) fail({what, ": rd_inflight high before the slot"});
    while (cyc < words_in) begin
      step();
      if (!rd_inflight)
        fail($sformatf("%s: rd_inflight low %0d clocks after the slot", what, cyc - base));
    end
  endtask

  task automatic test_read_inflight();
    int base;
    line_t line;
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_ECC] = 1'b1;
    cfg_err = '0;
    fault_seen.delete();
    wait_idle("read inflight");
    for (int phase = 0; phase < 4; phase++) begin
      string what = $sformatf("read inflight, phase %0d", phase);
      int entry = 20 + phase;
      int rmw_entry = 30 + phase;

      // Read entry
      info_write(0, entry, 3, entry[5:0], {$urandom(), 2'b00});
      line = random_line();
      @(posedge clk);
      base = cyc + 3;
      plan_slot(base, phase[0] ? `SCD_CMD_RDA : `SCD_CMD_RD, phase, 0, `SCD_SRC_SCHED,
                {1'b0, entry[5:0]});
      plan_line(first_ck(base, phase, 0), line, '0);
      expect_rret(rret_at(first_ck(base, phase, 0)), 3, entry[5:0], entry, line, 0);
      check_inflight(base, arrival(base, phase, 0), what);
      drain(what);
      wait_idle(what);

      // Merge read of a read-modify-write, one clock after its new line
      info_write(1, rmw_entry, 2, 0, {$urandom(), 2'b10});
      line = random_line();
      @(posedge clk);
      base = cyc + 3;
      plan_wdb(base - 1, rmw_entry, random_line(), random_mask());
      plan_slot(base, `SCD_CMD_RD, phase, 0, `SCD_SRC_SCHED, {1'b1, rmw_entry[5:0]});
      plan_line(first_ck(base, phase, 0), line, '0);
      check_inflight(base, arrival(base, phase, 0), {what, ", merge"});
      wait_rmw(rmw_entry, 1, {what, ", merge"});
      write_merged(rmw_entry, line, {what, ", merge write"});
      wait_idle(what);
    end
    check_fault("read inflight", 0, RDF_MISSING, 7'd0);
    $display("read inflight: read and merge read from the slot clock checked");
  endtask

  task automatic test_maint_read();
    int base;
    line_t line = random_line();
    burst_t raw;
    bmask_t raw_dbi_n;
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_ECC] = 1'b1;
    cfg_feat[`SCD_FEAT_RDBI] = 1'b1;
    mrd_seen.delete();
    read_burst(line, '0, 1, 1, raw, raw_dbi_n);
    @(posedge clk);
    base = cyc + 2;
    plan_slot(base, `SCD_CMD_RD, 2, 1, `SCD_SRC_TRAIN, 7'd5);
    plan_line(first_ck(base, 2, 1), line, '0);
    plan_slot(base + 4, `SCD_CMD_RD, 3, 0, `SCD_SRC_DRIFT, 7'd6);
    plan_line(first_ck(base + 4, 3, 0), line, '0);
    wait_until(base + 40);
    drain("maintenance read");
    if (mrd_seen.size() != 2) begin
      fail($sformatf("maintenance read: %0d mrd lines", mrd_seen.size()));
    end else begin
      if (mrd_seen[0].when != released(base, 2, 1) + 1) fail("maintenance read time");
      if ((mrd_seen[0].src != `SCD_SRC_TRAIN) || (mrd_seen[1].src != `SCD_SRC_DRIFT))
        fail("maintenance read source");
      foreach (mrd_seen[n])
        if ((mrd_seen[n].data !== raw) || (mrd_seen[n].dbi_n !== raw_dbi_n))
          fail("maintenance read data is not the raw burst");
    end
    check_fault("maintenance read", 0, RDF_MISSING, 7'd0);

    // a training read with its third word lost names its own source
    @(posedge clk);
    base = cyc + 2;
    plan_slot(base, `SCD_CMD_RD, 2, 1, `SCD_SRC_TRAIN, 7'd5);
    plan_line(first_ck(base, 2, 1), line, '0, 4'b0100);
    wait_until(base + 40);
    drain("maintenance read fault");
    check_fault("maintenance read fault", 1, RDF_GAP, 7'd5, `SCD_SRC_TRAIN);
    wait_idle("maintenance read fault");
    quiet_pulse();
    mrd_seen.delete();
    $display("maintenance read: routing, raw data and fault source checked");
  endtask

  // ==========================================================================
  // Read-modify-write and scrub
  // ==========================================================================
  task automatic test_rmw();
    int base;
    int accepted;
    line_t old_line[4];
    burst_t old_flips[4];
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_ECC] = 1'b1;
    cfg_feat[`SCD_FEAT_RDBI] = 1'b1;
    cfg_feat[`SCD_FEAT_WDBI] = 1'b1;
    ce_count = 0;
    ue_count = 0;

    // Entries 20..23: partial writes; 22 reads back uncorrectable
    for (int w = 20; w < 24; w++) info_write(1, w, w % 4, 0, {$urandom(), 2'b10});
    info_write(0, 30, 2, 6'd17, 34'h1);
    info_write(0, 31, 3, 6'd18, 34'h2);
    @(posedge clk);
    base = cyc + 2;
    for (int w = 20; w < 24; w++) begin
      old_line[w-20] = random_line();
      plan_wdb(base + w - 20, w, random_line(), random_mask());
    end

    // Back-to-back merge reads with new lines competing for the write port
    for (int w = 20; w < 24; w++) begin
      int when = base + 8 + (w - 20);
      old_flips[w-20] = (w == 22) ? flip_bits(2) : flip_bits(1);
      plan_slot(when, `SCD_CMD_RD, w % 4, 0, `SCD_SRC_SCHED, {1'b1, w[5:0]});
      plan_line(first_ck(when, w % 4, 0), old_line[w-20], old_flips[w-20]);
    end
    for (int n = 0; n < 4; n++)
      plan_wdb(arrival(base + 8, 0, 0) + 2 + n, 40 + n, random_line(), '1);
    for (int w = 20; w < 24; w++) begin
      wait_rmw(w, 1, "rmw");
      model_data[w] =
          merge(decoded_line(old_line[w-20], old_flips[w-20]), model_data[w], model_mask[w]);
      model_mask[w] = '1;
      model_poison[w] = (w == 22);
    end
    if ((ce_count != 3) || (ue_count != 1))
      fail($sformatf("rmw ecc counts ce %0d ue %0d", ce_count, ue_count));
    if (last_ecc_src != 2'd1) fail("ecc source of a read-modify-write");

    // Outgoing writes carry the merged lines, poison kept as a double error
    @(posedge clk);
    base = cyc + 2;
    for (int w = 20; w < 24; w++) plan_write(base + w - 20, w, w % 4);
    wait_until(base + 8);
    drain("rmw write");

    // The poisoned burst decodes as uncorrectable
    begin
      burst_t data;
      bmask_t mask_n;
      write_burst(model_data[22], model_mask[22], 1, 1, 0, 0, data, mask_n);
      for (int beat = 0; beat < 8; beat++) begin
        decode_t d = decode(data[beat*72+:64], data[beat*72+64+:8]);
        if (!d.double) fail("poisoned beat is not uncorrectable");
      end
    end

    // Forwards from a merged line and from the poisoned one
    forward(30, 21, accepted);
    expect_rret(accepted + 2, 2, 6'd17, 30, model_data[21], 0);
    wait_cycles(4);
    forward(31, 22, accepted);
    expect_rret(accepted + 2, 3, 6'd18, 31, model_data[22], 1);
    wait_cycles(4);
    drain("rmw forward");

    // Scrub: clean line keeps nothing, a corrected line is written back
    info_write(1, 24, PORT_SCRUB, 0, 34'h3);
    info_write(1, 25, PORT_SCRUB, 0, 34'h4);
    @(posedge clk);
    base = cyc + 2;
    plan_wdb(base, 24, '0, '0);
    plan_wdb(base + 1, 25, '0, '0);
    old_line[0] = random_line();
    old_line[1] = random_line();
    ce_count = 0;
    plan_slot(base + 4, `SCD_CMD_RD, 0, 0, `SCD_SRC_SCHED, {1'b1, 6'd24});
    plan_line(first_ck(base + 4, 0, 0), old_line[0], '0);
    wait_rmw(24, 0, "scrub clean");
    @(posedge clk);
    base = cyc + 2;
    plan_slot(base, `SCD_CMD_RD, 3, 1, `SCD_SRC_SCHED, {1'b1, 6'd25});
    plan_line(first_ck(base, 3, 1), old_line[1], flip_bits(1));
    wait_rmw(25, 1, "scrub corrected");
    if (ce_count != 1) fail("scrub ce count");
    if (last_ecc_src != 2'd2) fail("ecc source of a scrub");
    model_data[25] = old_line[1];
    model_mask[25] = '1;
    @(posedge clk);
    base = cyc + 2;
    plan_write(base, 25, 2);
    wait_until(base + 4);
    drain("scrub write");
    if (rmw_seen_entry.size() != 0) fail("extra rmw_done");
    $display("rmw: merge, poison, forward and scrub checked");
  endtask

  // ==========================================================================
  // Forwarding under write traffic
  // ==========================================================================
  task automatic test_forward();
    int base;
    int accepted;
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_ECC] = 1'b1;
    info_write(0, 40, 1, 6'd5, 34'h10);
    info_write(0, 41, 2, 6'd6, 34'h11);
    @(posedge clk);
    base = cyc + 2;
    for (int s = 0; s < 8; s++) plan_wdb(base + s, s, random_line(), '1);

    // Writes every clock while the forward waits
    for (int s = 0; s < 8; s++) plan_write(base + 12 + s, s, $urandom_range(3));
    wait_until(base + 12);
    forward(40, 3, accepted);
    if (accepted < base + 20) fail($sformatf("forward accepted at %0d under writes", accepted));
    expect_rret(accepted + 2, 1, 6'd5, 40, model_data[3], 0);
    drain("forward under writes");

    // A forward whose data lands with a DRAM line waits one clock. The burst
    // starts in phase 1, so the line may leave as soon as it completes.
    begin
      line_t line = random_line();
      int when;
      @(posedge clk);
      base = cyc + 2;
      plan_slot(base, `SCD_CMD_RD, 1, 0, `SCD_SRC_SCHED, {1'b0, 6'd41});
      when = arrival(base, 1, 0);
      plan_line(first_ck(base, 1, 0), line, '0);
      expect_rret(when + 1, 2, 6'd6, 41, line, 0);
      expect_rret(when + 2, 1, 6'd5, 40, model_data[5], 0);
      wait_until(when - 1);
      forward(40, 5, accepted);
      if (accepted != when - 1) fail($sformatf("forward accepted at %0d", accepted));
      drain("forward behind dram");
    end
    $display("forward: write traffic and dram priority checked");
  endtask

  // ==========================================================================
  // Random mix: writes, reads and forwards together
  // ==========================================================================
  // Write CRC framing
  // ==========================================================================
  // Training burst as the DFI must see it: DBI per lane, no DM masking
  function automatic void training_burst(burst_t raw, output wbeat_exp_t e);
    bit dbi_on = cfg_feat[`SCD_FEAT_WDBI] && !cfg_feat[`SCD_FEAT_DM];
    for (int index = 0; index < 72; index++) begin
      logic [8:0] coded = dbi_encode(raw[index*8+:8], dbi_on);
      e.data[index*8+:8] = coded[7:0];
      e.mask_n[index] = dbi_on ? coded[8] : 1'b1;
    end
    add_crc(e);
  endfunction

  task automatic test_write_crc(bit wdbi, bit dm);
    int base;
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_ECC] = 1'b1;
    cfg_feat[`SCD_FEAT_WCRC] = 1'b1;
    cfg_feat[`SCD_FEAT_WDBI] = wdbi;
    cfg_feat[`SCD_FEAT_DM] = dm;
    @(posedge clk);
    base = cyc + 2;
    for (int s = 0; s < 16; s++) plan_wdb(base + s, s, random_line(), dm ? random_mask() : '1);

    // Scheduler writes, back to back and spaced
    for (int s = 0; s < 16; s++) plan_write(base + 20 + s, s, $urandom_range(3));
    for (int s = 0; s < 8; s++) plan_write(base + 40 + 3 * s, 15 - s, $urandom_range(3));
    wait_until(base + 70);
    drain($sformatf("write CRC wdbi=%0d dm=%0d", wdbi, dm));

    // Training writes take their burst from trn_wdata
    for (int n = 0; n < 6; n++) begin
      wbeat_exp_t e;
      burst_t raw;
      for (int word = 0; word < 18; word++) raw[word*32+:32] = $urandom();
      if (n == 0) raw = '0;
      trn_wdata = raw;
      @(posedge clk);
      base = cyc + 2;
      plan_slot(base, `SCD_CMD_WR, n % 4, 0, `SCD_SRC_TRAIN, {1'b1, 6'($urandom_range(15))});
      training_burst(raw, e);
      e.when  = base + `SCD_WBEAT_LAT;
      e.phase = 2'(n % 4);
      wbeat_exp.push_back(e);
      wait_until(base + 4);
    end
    drain("training writes");

    // PDA bursts of both sources, each with its own lane mask
    for (int n = 0; n < 4; n++) begin
      wbeat_exp_t e;
      bit train = n[0];
      logic [8:0] lanes = $urandom();
      logic [8:0] other = ~lanes;
      pda_mask     = train ? other : lanes;
      trn_pda_mask = train ? lanes : other;
      @(posedge clk);
      base = cyc + 2;
      plan_slot(base, `SCD_CMD_MRS, n, 0, train ? `SCD_SRC_TRAIN : `SCD_SRC_INIT, 7'b000_0001);
      e.when   = base + `SCD_WBEAT_LAT;
      e.phase  = n[1:0];
      e.mask_n = '1;
      for (int beat = 0; beat < 8; beat++)
      for (int lane = 0; lane < 9; lane++) e.data[(beat*9+lane)*8+:8] = lanes[lane] ? 8'hfe : 8'hff;
      add_crc(e);
      wbeat_exp.push_back(e);
      wait_until(base + 6);
    end
    drain("training and init PDA with CRC");
    trn_wdata = '0;
    $display("write CRC: BL10 tail, training bursts and PDA with DBI %0d and DM %0d checked",
             wdbi, dm);
  endtask

  // ==========================================================================
  task automatic test_random(int clocks);
    int base;
    int last_rd = -10;
    int last_phase = 0;
    bit last_rank = 0;
    int forwards = 0;
    int next_rd_entry = 0;
    int held_ck = -100;
    int held_entry[$];
    line_t held_line[$];
    logic [2:0] rd_port[64];
    logic [5:0] rd_slot[64];
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_ECC] = 1'b1;
    cfg_feat[`SCD_FEAT_RDBI] = $urandom_range(1);
    cfg_feat[`SCD_FEAT_WDBI] = $urandom_range(1);
    timing_err_count = 0;
    for (int e = 0; e < 64; e++) begin
      rd_port[e] = $urandom_range(3);
      rd_slot[e] = $urandom();
      info_write(0, e, rd_port[e], rd_slot[e], {$urandom(), 2'b11});
    end
    @(posedge clk);
    base = cyc + 2;
    for (int s = 0; s < 32; s++) plan_wdb(base + s, s, random_line(), '1);
    base = base + 40;

    // One column command per clock at most
    for (int i = 0; i < clocks; i++) begin
      int pick = $urandom_range(9);
      int when = base + i;
      if (pick < 4) begin
        plan_write(when, $urandom_range(31), $urandom_range(3));
      end else if (pick < 7) begin
        // tCCD_S: a read in the next clock never starts at an earlier phase
        int phase = (last_rd == when - 1) ? $urandom_range(3, last_phase) : $urandom_range(3);
        int e = next_rd_entry;
        line_t line = random_line();
        // A rank switch leaves a gap, as the rank-to-rank timing does
        bit rank = (last_rd >= when - 3) ? last_rank : $urandom_range(1);

        // The bank unit ends a run after SCD_RD_RUN reads
        if ((held_entry.size() == `SCD_RD_RUN) && (first_ck(when, phase, rank) == held_ck + 4)) begin
          if (phase == 3) continue;
          phase++;
        end
        next_rd_entry = (next_rd_entry + 1) % 48;
        plan_slot(when, `SCD_CMD_RD, phase, rank, `SCD_SRC_SCHED, {1'b0, e[5:0]});
        plan_line(first_ck(when, phase, rank), line, '0);

        // The lines of a run return once the run has ended
        if (first_ck(when, phase, rank) != held_ck + 4) begin
          while (held_entry.size() != 0) begin
            int h = held_entry.pop_front();
            expect_rret(rret_at(held_ck), rd_port[h], rd_slot[h], h, held_line.pop_front(), 0);
          end
        end
        held_ck = first_ck(when, phase, rank);
        held_entry.push_back(e);
        held_line.push_back(line);
        last_rd = when;
        last_phase = phase;
        last_rank = rank;
      end
    end

    while (held_entry.size() != 0) begin
      int h = held_entry.pop_front();
      expect_rret(rret_at(held_ck), rd_port[h], rd_slot[h], h, held_line.pop_front(), 0);
    end

    // Forwards run against the same traffic, one outstanding at a time
    wait_until(base);
    for (int n = 0; cyc < base + clocks; n++) begin
      int accepted;
      int e = 48 + (n % 16);
      int slot = $urandom_range(31);
      rret_exp_t f;
      f.when = -1;
      f.port = rd_port[e];
      f.slot = rd_slot[e];
      f.entry = e[5:0];
      f.data = model_data[slot];
      f.poison = 0;
      fwd_exp[e] = f;
      forward(e, slot, accepted);
      forwards++;
      while (fwd_exp.exists(e) && (cyc < base + clocks + 100)) step();
    end
    drain("random");
    if (fwd_exp.size() != 0) fail("random: forwards not returned");
    if (forwards < 20) fail($sformatf("random: only %0d forwards", forwards));
    fwd_exp.delete();
    if (timing_err_count != 0) fail("random: timing errors");
    $display("random: %0d clocks of mixed traffic with %0d forwards checked", clocks, forwards);
  endtask

  // ==========================================================================
  // ECC off: DM path, plain read data
  // ==========================================================================
  task automatic test_ecc_off();
    int base;
    line_t line = random_line();
    lmask_t mask = random_mask();
    burst_t data;
    bmask_t mask_n;

    // Main instance with ECC clear and DM set: DM wins over write DBI
    cfg_feat = '0;
    cfg_feat[`SCD_FEAT_DM] = 1'b1;
    cfg_feat[`SCD_FEAT_WDBI] = 1'b1;
    @(posedge clk);
    base = cyc + 2;
    plan_wdb(base, 7, line, mask);
    plan_write(base + 3, 7, 1);
    wait_until(base + 6);
    drain("ecc off dm");

    // Minimal instance
    min_cfg_feat = '0;
    min_cfg_feat[`SCD_FEAT_DM] = 1'b1;
    write_burst(line, mask, 0, 0, 1, 0, data, mask_n);
    @(posedge clk);
    #2;
    min_wdb_wr_en   = 1'b1;
    min_wdb_wr_slot = 6'd2;
    min_wdb_wr_data = line;
    min_wdb_wr_mask = mask;
    @(posedge clk);
    #2;
    min_wdb_wr_en = 1'b0;
    min_slot_valid = 4'b0100;
    min_slot_cmd = {4'd0, `SCD_CMD_WR, 8'd0};
    min_slot_tag = {7'd0, 7'h42, 14'd0};
    base = cyc;
    @(posedge clk);
    #2;
    min_slot_valid = '0;
    wait_until(base + 2);
    @(negedge clk);
    if (!min_wbeat_valid || (min_wbeat_phase != 2)) fail("minimal build write burst timing");
    if (min_wbeat_data !== data) fail("minimal build write data");
    if (min_wbeat_mask_n !== mask_n) fail("minimal build DM_n");
    for (int beat = 0; beat < 8; beat++) begin
      if (min_wbeat_data[beat*72+64+:8] != 8'h00) fail("minimal build check lane not zero");
      if (min_wbeat_mask_n[beat*9+8] != 1'b0) fail("minimal build check lane not masked");
    end

    // Read data passes without decode or poison
    begin
      burst_t raw;
      for (int i = 0; i < 18; i++) raw[i*32+:32] = $urandom();
      info_write(0, 1, 3, 6'd9, 34'h5);
      @(posedge clk);
      #2;
      min_slot_valid = 4'b0001;
      min_slot_cmd = {12'd0, `SCD_CMD_RD};
      min_slot_tag = {21'd0, 7'h01};
      base = cyc;
      @(posedge clk);
      #2;
      min_slot_valid = '0;
      wait_until(arrival(base, 0, 0));
      min_s_rword_valid = 4'hF;
      min_s_rword_data  = raw;
      @(posedge clk);
      #2;
      min_s_rword_valid = 4'h0;
      @(posedge clk);
      @(negedge clk);
      if (!min_rret_valid) fail("minimal build read return missing");
      for (int beat = 0; beat < 8; beat++)
      if (min_rret_data[beat*64+:64] !== raw[beat*72+:64]) fail("minimal build read data");
      if (min_rret_poison || min_ecc_ce || min_ecc_ue) fail("minimal build poison or ecc event");
      if (min_rret_port != 3 || min_rret_slot != 9) fail("minimal build read info");
    end
    $display("ecc off: DM path and plain reads checked");
  endtask

  // ==========================================================================
  // Stray word after reset
  // ==========================================================================
  // No read is open after reset, so a word in the first clock out of reset
  // is dropped without a fault while rd_quiet is high.
  task automatic test_reset_stray();
    step();
    rst_n = 1'b0;
    fault_seen.delete();
    wait_cycles(4);
    rd_quiet = 1'b1;
    plan_word(4 * cyc, '1, '1);
    step();
    rst_n = 1'b1;
    wait_cycles(10);
    rd_quiet = 1'b0;
    check_fault("stray word after reset", 0, RDF_MISSING, 7'd0);
    $display("reset: stray word under rd_quiet checked");
  endtask

  // The minimal instance shares the information bus
  assign min_info_wr_en = info_wr_en;

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    init();
    cfg_dfi[`SCD_DFI_RDLAT_R0] = RD_LAT_R0;
    cfg_dfi[`SCD_DFI_RDLAT_R1] = RD_LAT_R1;
    cfg_dfi[`SCD_DFI_RD_TOL]   = RD_TOL;

    test_secded();
    test_dbi();

    repeat (4) @(posedge clk);
    #2;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    test_write_path(0, 0);
    test_write_path(1, 0);
    test_write_path(1, 1);
    test_pda();
    test_write_crc(0, 0);
    test_write_crc(1, 0);
    test_write_crc(0, 1);
    test_read_match();
    test_read_faults();
    test_read_late_adjacent();
    test_read_shifted_run();
    test_read_discard();
    test_read_release();
    test_read_records();
    test_read_fail();
    test_read_fail_race();
    test_read_inflight();
    test_maint_read();
    test_rmw();
    test_forward();
    test_random(400);
    test_ecc_off();
    test_reset_stray();

    wait_cycles(10);
    if (timing_err_count != 0) fail("unexpected timing errors at the end");
    if (merge_park_count == 0) fail("merge write-back never waited for a new line");
    if (fwd_hold_count == 0) fail("forward never waited behind DRAM data");
    if (errors != 0) begin
      $display("TEST tb_datapath FAIL: %0d errors", errors);
      $fatal(1, "failed");
    end
    $display("TEST tb_datapath PASS");
    $finish;
  end

endmodule
