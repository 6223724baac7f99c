// ============================================================================
// scd_tb.sv : Scolecite-DMC top-level testbench harness
// ============================================================================
`include "scd_defs.vh"

module scd_tb #(
    parameter int ECC_EN          = 1,
    parameter int WCRC_EN         = 1,
    parameter int CAPAR_EN        = 1,
    parameter int DBI_EN          = 1,
    parameter int DRIFT_EN        = 1,
    parameter int RANKS           = 2,
    parameter int BANKS_PER_GROUP = 4,
    parameter int RD_ENTRIES      = 64,
    parameter int WR_ENTRIES      = 48
) ();
  import scd_tb_pkg::*;
  import scd_tb_ddr4_pkg::*;
  import scd_tb_train_pkg::*;

  localparam int ID_W   = `SCD_AXI_ID_W;
  localparam int ADDR_W = `SCD_AXI_ADDR_W;
  localparam int LEN_W  = `SCD_AXI_LEN_W;
  localparam int DATA_W = `SCD_AXI_DATA_W;
  localparam int STRB_W = `SCD_AXI_STRB_W;
  localparam int QOS_W  = `SCD_AXI_QOS_W;
  localparam int PH     = `SCD_PHASES;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  scd_tb_env env;

  always #1250 clk = ~clk;

  initial env = scd_tb_env::get();

  always @(negedge clk) env.cycle++;

  // ==========================================================================
  // AXI ports
  // ==========================================================================
  logic [ID_W-1:0]   awid    [4];
  logic [ADDR_W-1:0] awaddr  [4];
  logic [LEN_W-1:0]  awlen   [4];
  logic [2:0]        awsize  [4];
  logic [1:0]        awburst [4];
  logic              awlock  [4];
  logic [3:0]        awcache [4];
  logic [2:0]        awprot  [4];
  logic [QOS_W-1:0]  awqos   [4];
  logic              awvalid [4];
  logic              awready [4];
  logic [DATA_W-1:0] wdata   [4];
  logic [STRB_W-1:0] wstrb   [4];
  logic              wlast   [4];
  logic              wvalid  [4];
  logic              wready  [4];
  logic [ID_W-1:0]   bid     [4];
  logic [1:0]        bresp   [4];
  logic              bvalid  [4];
  logic              bready  [4];
  logic [ID_W-1:0]   arid    [4];
  logic [ADDR_W-1:0] araddr  [4];
  logic [LEN_W-1:0]  arlen   [4];
  logic [2:0]        arsize  [4];
  logic [1:0]        arburst [4];
  logic              arlock  [4];
  logic [3:0]        arcache [4];
  logic [2:0]        arprot  [4];
  logic [QOS_W-1:0]  arqos   [4];
  logic              arvalid [4];
  logic              arready [4];
  logic [ID_W-1:0]   rid     [4];
  logic [DATA_W-1:0] rdata   [4];
  logic [1:0]        rresp   [4];
  logic              rlast   [4];
  logic              rvalid  [4];
  logic              rready  [4];

  genvar gi;
  generate
    for (gi = 0; gi < 4; gi++) begin : g_axi
      scd_tb_axi_master #(
          .PORT(gi)
      ) u_axi (
          .clk      (clk),
          .rst_n    (rst_n),
          .m_awid   (awid[gi]),
          .m_awaddr (awaddr[gi]),
          .m_awlen  (awlen[gi]),
          .m_awsize (awsize[gi]),
          .m_awburst(awburst[gi]),
          .m_awlock (awlock[gi]),
          .m_awcache(awcache[gi]),
          .m_awprot (awprot[gi]),
          .m_awqos  (awqos[gi]),
          .m_awvalid(awvalid[gi]),
          .m_awready(awready[gi]),
          .m_wdata  (wdata[gi]),
          .m_wstrb  (wstrb[gi]),
          .m_wlast  (wlast[gi]),
          .m_wvalid (wvalid[gi]),
          .m_wready (wready[gi]),
          .m_bid    (bid[gi]),
          .m_bresp  (bresp[gi]),
          .m_bvalid (bvalid[gi]),
          .m_bready (bready[gi]),
          .m_arid   (arid[gi]),
          .m_araddr (araddr[gi]),
          .m_arlen  (arlen[gi]),
          .m_arsize (arsize[gi]),
          .m_arburst(arburst[gi]),
          .m_arlock (arlock[gi]),
          .m_arcache(arcache[gi]),
          .m_arprot (arprot[gi]),
          .m_arqos  (arqos[gi]),
          .m_arvalid(arvalid[gi]),
          .m_arready(arready[gi]),
          .m_rid    (rid[gi]),
          .m_rdata  (rdata[gi]),
          .m_rresp  (rresp[gi]),
          .m_rlast  (rlast[gi]),
          .m_rvalid (rvalid[gi]),
          .m_rready (rready[gi])
      );
    end
  endgenerate

  // ==========================================================================
  // APB, interrupt and DFI
  // ==========================================================================
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic [`SCD_APB_ADDR_W-1:0]  paddr;
  logic [31:0]                 pwdata;
  logic [3:0]                  pstrb;
  logic [2:0]                  pprot;
  logic [31:0]                 prdata;
  logic                        pready;
  logic                        pslverr;
  logic                        irq;

  logic [PH*`SCD_DRAM_ADDR_W-1:0]  dfi_address;
  logic [PH*`SCD_BA_W-1:0]         dfi_bank;
  logic [PH*`SCD_BG_W-1:0]         dfi_bg;
  logic [PH-1:0]                   dfi_act_n;
  logic [PH-1:0]                   dfi_ras_n;
  logic [PH-1:0]                   dfi_cas_n;
  logic [PH-1:0]                   dfi_we_n;
  logic [PH*RANKS-1:0]             dfi_cs_n;
  logic [PH*RANKS-1:0]             dfi_cke;
  logic [PH*RANKS-1:0]             dfi_odt;
  logic [PH-1:0]                   dfi_reset_n;
  logic [PH-1:0]                   dfi_parity_in;
  logic [PH*`SCD_PHASE_DATA_W-1:0] dfi_wrdata;
  logic [PH-1:0]                   dfi_wrdata_en;
  logic [PH*`SCD_PHASE_MASK_W-1:0] dfi_wrdata_mask;
  logic [PH-1:0]                   dfi_rddata_en;
  logic [PH*`SCD_PHASE_DATA_W-1:0] dfi_rddata;
  logic [PH-1:0]                   dfi_rddata_valid;
  logic [PH*`SCD_PHASE_MASK_W-1:0] dfi_rddata_dbi_n;
  logic [PH-1:0]                   dfi_alert_n;
  logic                            dfi_init_start;
  logic                            dfi_init_complete;
  logic                            dfi_ctrlupd_req;
  logic                            dfi_ctrlupd_ack;
  logic                            dfi_phyupd_req;
  logic [1:0]                      dfi_phyupd_type;
  logic                            dfi_phyupd_ack;
  logic                            tap_valid;
  logic                            tap_ready;
  logic                            tap_rank;
  logic [3:0]                      tap_lane;
  logic [3:0]                      tap_bit;
  logic [2:0]                      tap_kind;
  logic [7:0]                      tap_value;
  logic                            cap_req;
  logic                            cap_rank;
  logic [2:0]                      cap_kind;
  logic                            cap_valid;
  logic [`SCD_DQ_W-1:0]            cap_dq;
  logic [`SCD_DQ_BYTES-1:0]        cap_dqs;

  scd_tb_apb_master u_apb (
      .clk      (clk),
      .rst_n    (rst_n),
      .m_psel   (psel),
      .m_penable(penable),
      .m_pwrite (pwrite),
      .m_paddr  (paddr),
      .m_pwdata (pwdata),
      .m_pstrb  (pstrb),
      .m_pprot  (pprot),
      .m_prdata (prdata),
      .m_pready (pready),
      .m_pslverr(pslverr)
  );

  scd_tb_phy #(
      .RANKS(RANKS)
  ) u_phy (
      .clk              (clk),
      .dfi_address      (dfi_address),
      .dfi_bank         (dfi_bank),
      .dfi_bg           (dfi_bg),
      .dfi_act_n        (dfi_act_n),
      .dfi_ras_n        (dfi_ras_n),
      .dfi_cas_n        (dfi_cas_n),
      .dfi_we_n         (dfi_we_n),
      .dfi_cs_n         (dfi_cs_n),
      .dfi_cke          (dfi_cke),
      .dfi_odt          (dfi_odt),
      .dfi_reset_n      (dfi_reset_n),
      .dfi_parity_in    (dfi_parity_in),
      .dfi_wrdata       (dfi_wrdata),
      .dfi_wrdata_en    (dfi_wrdata_en),
      .dfi_wrdata_mask  (dfi_wrdata_mask),
      .dfi_rddata_en    (dfi_rddata_en),
      .dfi_rddata       (dfi_rddata),
      .dfi_rddata_valid (dfi_rddata_valid),
      .dfi_rddata_dbi_n (dfi_rddata_dbi_n),
      .dfi_alert_n      (dfi_alert_n),
      .dfi_init_start   (dfi_init_start),
      .dfi_init_complete(dfi_init_complete),
      .dfi_ctrlupd_req  (dfi_ctrlupd_req),
      .dfi_ctrlupd_ack  (dfi_ctrlupd_ack),
      .dfi_phyupd_req   (dfi_phyupd_req),
      .dfi_phyupd_type  (dfi_phyupd_type),
      .dfi_phyupd_ack   (dfi_phyupd_ack),
      .tap_valid        (tap_valid),
      .tap_ready        (tap_ready),
      .tap_rank         (tap_rank),
      .tap_lane         (tap_lane),
      .tap_bit          (tap_bit),
      .tap_kind         (tap_kind),
      .tap_value        (tap_value),
      .cap_req          (cap_req),
      .cap_rank         (cap_rank),
      .cap_kind         (cap_kind),
      .cap_valid        (cap_valid),
      .cap_dq           (cap_dq),
      .cap_dqs          (cap_dqs)
  );

  // ==========================================================================
  // Design under test
  // ==========================================================================
`define SCD_TB_AXI(n) \
      .s_axi``n``_awid   (awid[n]),    .s_axi``n``_awaddr (awaddr[n]),  .s_axi``n``_awlen  (awlen[n]), \
      .s_axi``n``_awsize (awsize[n]),  .s_axi``n``_awburst(awburst[n]), .s_axi``n``_awlock (awlock[n]), \
      .s_axi``n``_awcache(awcache[n]), .s_axi``n``_awprot (awprot[n]),  .s_axi``n``_awqos  (awqos[n]), \
      .s_axi``n``_awvalid(awvalid[n]), .s_axi``n``_awready(awready[n]), .s_axi``n``_wdata  (wdata[n]), \
      .s_axi``n``_wstrb  (wstrb[n]),   .s_axi``n``_wlast  (wlast[n]),   .s_axi``n``_wvalid (wvalid[n]), \
      .s_axi``n``_wready (wready[n]),  .s_axi``n``_bid    (bid[n]),     .s_axi``n``_bresp  (bresp[n]), \
      .s_axi``n``_bvalid (bvalid[n]),  .s_axi``n``_bready (bready[n]),  .s_axi``n``_arid   (arid[n]), \
      .s_axi``n``_araddr (araddr[n]),  .s_axi``n``_arlen  (arlen[n]),   .s_axi``n``_arsize (arsize[n]), \
      .s_axi``n``_arburst(arburst[n]), .s_axi``n``_arlock (arlock[n]),  .s_axi``n``_arcache(arcache[n]), \
      .s_axi``n``_arprot (arprot[n]),  .s_axi``n``_arqos  (arqos[n]),   .s_axi``n``_arvalid(arvalid[n]), \
      .s_axi``n``_arready(arready[n]), .s_axi``n``_rid    (rid[n]),     .s_axi``n``_rdata  (rdata[n]), \
      .s_axi``n``_rresp  (rresp[n]),   .s_axi``n``_rlast  (rlast[n]),   .s_axi``n``_rvalid (rvalid[n]), \
      .s_axi``n``_rready (rready[n]),

  scd_top #(
      .ECC_EN         (ECC_EN),
      .WCRC_EN        (WCRC_EN),
      .CAPAR_EN       (CAPAR_EN),
      .DBI_EN         (DBI_EN),
      .DRIFT_EN       (DRIFT_EN),
      .RANKS          (RANKS),
      .BANKS_PER_GROUP(BANKS_PER_GROUP),
      .RD_ENTRIES     (RD_ENTRIES),
      .WR_ENTRIES     (WR_ENTRIES)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      `SCD_TB_AXI(0)
      `SCD_TB_AXI(1)
      `SCD_TB_AXI(2)
      `SCD_TB_AXI(3)
      .s_apb_psel         (psel),
      .s_apb_penable      (penable),
      .s_apb_pwrite       (pwrite),
      .s_apb_paddr        (paddr),
      .s_apb_pwdata       (pwdata),
      .s_apb_pstrb        (pstrb),
      .s_apb_pprot        (pprot),
      .s_apb_prdata       (prdata),
      .s_apb_pready       (pready),
      .s_apb_pslverr      (pslverr),
      .irq                (irq),
      .m_dfi_address      (dfi_address),
      .m_dfi_bank         (dfi_bank),
      .m_dfi_bg           (dfi_bg),
      .m_dfi_act_n        (dfi_act_n),
      .m_dfi_ras_n        (dfi_ras_n),
      .m_dfi_cas_n        (dfi_cas_n),
      .m_dfi_we_n         (dfi_we_n),
      .m_dfi_cs_n         (dfi_cs_n),
      .m_dfi_cke          (dfi_cke),
      .m_dfi_odt          (dfi_odt),
      .m_dfi_reset_n      (dfi_reset_n),
      .m_dfi_parity_in    (dfi_parity_in),
      .m_dfi_wrdata       (dfi_wrdata),
      .m_dfi_wrdata_en    (dfi_wrdata_en),
      .m_dfi_wrdata_mask  (dfi_wrdata_mask),
      .m_dfi_rddata_en    (dfi_rddata_en),
      .m_dfi_rddata       (dfi_rddata),
      .m_dfi_rddata_valid (dfi_rddata_valid),
      .m_dfi_rddata_dbi_n (dfi_rddata_dbi_n),
      .m_dfi_alert_n      (dfi_alert_n),
      .m_dfi_init_start   (dfi_init_start),
      .m_dfi_init_complete(dfi_init_complete),
      .m_dfi_ctrlupd_req  (dfi_ctrlupd_req),
      .m_dfi_ctrlupd_ack  (dfi_ctrlupd_ack),
      .m_dfi_phyupd_req   (dfi_phyupd_req),
      .m_dfi_phyupd_type  (dfi_phyupd_type),
      .m_dfi_phyupd_ack   (dfi_phyupd_ack),
      .m_phy_tap_valid    (tap_valid),
      .m_phy_tap_ready    (tap_ready),
      .m_phy_tap_rank     (tap_rank),
      .m_phy_tap_lane     (tap_lane),
      .m_phy_tap_bit      (tap_bit),
      .m_phy_tap_kind     (tap_kind),
      .m_phy_tap_value    (tap_value),
      .m_phy_cap_req      (cap_req),
      .m_phy_cap_rank     (cap_rank),
      .m_phy_cap_kind     (cap_kind),
      .m_phy_cap_valid    (cap_valid),
      .m_phy_cap_dq       (cap_dq),
      .m_phy_cap_dqs      (cap_dqs)
  );
`undef SCD_TB_AXI

  scd_tb_busmon #(
      .RANKS(RANKS)
  ) u_busmon (
      .clk        (clk),
      .rst_n      (rst_n),
      .dfi_address(dfi_address),
      .dfi_bank   (dfi_bank),
      .dfi_bg     (dfi_bg),
      .dfi_act_n  (dfi_act_n),
      .dfi_ras_n  (dfi_ras_n),
      .dfi_cas_n  (dfi_cas_n),
      .dfi_we_n   (dfi_we_n),
      .dfi_cs_n   (dfi_cs_n),
      .dfi_reset_n(dfi_reset_n),
      .arvalid    (arvalid),
      .arready    (arready),
      .awvalid    (awvalid),
      .awready    (awready)
  );

  // ==========================================================================
  // Harness checks
  // ==========================================================================
  // Ports must not accept while the logic behind them is in reset. Outputs
  // are registered, so the check starts on the second clock of reset.
  int reset_clocks;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_clocks <= reset_clocks + 1;
      if (reset_clocks >= 2) env.dut_reset_seen = 1;
      if (reset_clocks >= 1) begin
        for (int p = 0; p < 4; p++)
          if (awready[p] || wready[p] || arready[p] || bvalid[p] || rvalid[p])
            env.error($sformatf("AXI port %0d handshake signal high during reset", p));
        if (pready && psel) env.error("APB PREADY high during reset");
      end
    end else begin
      reset_clocks <= 0;
    end
    if (!env.finished && !env.failed && env.cycle > env.watchdog)
      env.error($sformatf("watchdog expired after %0d clocks,%s", env.cycle, env.open_summary()));
    if (!env.finished && !env.failed && env.live.size() > 0 && env.cycle - env.last_progress > env.stall_limit)
      env.error($sformatf("no request completed for %0d clocks,%s", env.stall_limit, env.open_summary()));
  end

  // ==========================================================================
  // Tests
  // ==========================================================================
  // Each test runs from an initial block of its own, registered beside its
  // task. One dispatch block would inline every test into one coroutine,
  // which the C++ compiler takes tens of minutes to build.
  bit test_go;
  bit test_claimed;
  bit test_done;

`define SCD_TB_TEST(NAME, CALL) \
  initial begin : run_``NAME \
    wait (test_go); \
    if (env.test_name == `"NAME`") begin \
      test_claimed = 1; \
      CALL; \
      test_done = 1; \
    end \
  end

`include "scd_tb_fw.svh"
`include "scd_tb_tests.svh"
`include "scd_tb_tests_err.svh"
`include "scd_tb_tests_train.svh"
`include "scd_tb_tests_cover.svh"
`include "scd_tb_tests_read.svh"
`include "scd_tb_tests_maint.svh"
`include "scd_tb_tests_dev.svh"
`include "scd_tb_tests_halt.svh"
`include "scd_tb_tests_soak.svh"
`include "scd_tb_tests_qos.svh"
`include "scd_tb_tests_rules.svh"
`include "scd_tb_tests_ports.svh"
`include "scd_tb_tests_close.svh"
`include "scd_tb_tests_edge.svh"
`include "scd_tb_tests_drift_start.svh"
`include "scd_tb_tests_probe.svh"
`include "scd_tb_tests_apply.svh"
`include "scd_tb_tests_sched.svh"
`include "scd_tb_tests_age.svh"
`include "scd_tb_tests_wcrc.svh"

  initial begin
    string name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", name)) name = "random_mixed_1rank";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    env.test_name = name;
    env.seed      = seed;
    void'($urandom(seed));
    env.cfg.build_ecc   = ECC_EN != 0;
    env.cfg.build_wcrc  = WCRC_EN != 0;
    env.cfg.build_capar = CAPAR_EN != 0;
    env.cfg.build_dbi   = DBI_EN != 0;
    env.cfg.build_drift = DRIFT_EN != 0;
    env.watchdog = 150000;
    if ($value$plusargs("trace_line=%h", env.trace_line)) env.trace_en = 1;
    if ($test$plusargs("dram_log")) dram.print_en = 1;
    test_go = 1;
    #1;
    if (!test_claimed) env.error($sformatf("unknown test %s", name));
    wait (test_done);
    end_checks();
    env.pass();
    $finish;
  end

endmodule
