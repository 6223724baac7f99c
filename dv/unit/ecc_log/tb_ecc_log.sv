// ============================================================================
// tb_ecc_log.sv : ECC log unit testbench
// ============================================================================
`timescale 1ns / 1ps
`include "scd_defs.vh"
`include "scd_regs_defs.vh"

module tb_ecc_log;

  localparam int SOURCES = `SCD_ECC_SOURCES;
  localparam int LOG_W = `SCD_ECC_LOG_W;
  localparam int INSTANCES = 2;
  localparam int WITH_ECC = 0;
  localparam int NO_ECC = 1;

  // ==========================================================================
  // Clock, reset and stimulus
  // ==========================================================================
  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       ecc_ce = 1'b0;
  logic                       ecc_ue = 1'b0;
  logic [          LOG_W-1:0] ecc_log = '0;
  logic [                1:0] ecc_src = '0;
  logic                       ecc_reg_wr = 1'b0;
  logic [`SCD_APB_ADDR_W-1:0] xreg_addr = '0;
  logic [               31:0] xreg_wdata = '0;

  logic [               31:0] rdata   [INSTANCES];
  logic                       hit     [INSTANCES];
  logic                       int_ce  [INSTANCES];
  logic                       int_ue  [INSTANCES];

  always #5 clk = ~clk;

  scd_ecc_log #(
      .ECC_EN(1)
  ) u_log (
      .clk          (clk),
      .rst_n        (rst_n),
      .ecc_ce       (ecc_ce),
      .ecc_ue       (ecc_ue),
      .ecc_log      (ecc_log),
      .ecc_src      (ecc_src),
      .ecc_reg_wr   (ecc_reg_wr),
      .xreg_addr    (xreg_addr),
      .xreg_wdata   (xreg_wdata),
      .ecc_reg_rdata(rdata[WITH_ECC]),
      .ecc_reg_hit  (hit[WITH_ECC]),
      .int_ecc_ce   (int_ce[WITH_ECC]),
      .int_ecc_ue   (int_ue[WITH_ECC])
  );

  scd_ecc_log #(
      .ECC_EN(0)
  ) u_no_log (
      .clk          (clk),
      .rst_n        (rst_n),
      .ecc_ce       (ecc_ce),
      .ecc_ue       (ecc_ue),
      .ecc_log      (ecc_log),
      .ecc_src      (ecc_src),
      .ecc_reg_wr   (ecc_reg_wr),
      .xreg_addr    (xreg_addr),
      .xreg_wdata   (xreg_wdata),
      .ecc_reg_rdata(rdata[NO_ECC]),
      .ecc_reg_hit  (hit[NO_ECC]),
      .int_ecc_ce   (int_ce[NO_ECC]),
      .int_ecc_ue   (int_ue[NO_ECC])
  );

  int errors = 0;
  int cycles = 0;

  task automatic fail(input string message);
    errors++;
    $display("ERROR @%0t: %s", $time, message);
    if ($test$plusargs("first_error_fatal")) $fatal(1, "stopped at the first error");
    if (errors > 20) begin
      $display("TEST tb_ecc_log FAIL: too many errors");
      $fatal(1);
    end
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > 500000) begin
      $display("TEST tb_ecc_log FAIL: watchdog expired");
      $fatal(1);
    end
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================
  int unsigned      ce_count   [SOURCES];
  int unsigned      ue_count   [SOURCES];
  bit               first_valid[SOURCES];
  logic [LOG_W-1:0] first_log  [SOURCES];
  bit               last_valid [SOURCES];
  logic [LOG_W-1:0] last_log   [SOURCES];
  int unsigned      threshold;
  int               exp_int_ce;
  int               exp_int_ue;
  int               seen_int_ce;
  int               seen_int_ue;

  task automatic model_reset();
    for (int s = 0; s < SOURCES; s++) model_clear(s);
    threshold   = 0;
    exp_int_ce  = 0;
    exp_int_ue  = 0;
    seen_int_ce = 0;
    seen_int_ue = 0;
  endtask

  task automatic model_clear(input int s);
    ce_count[s]    = 0;
    ue_count[s]    = 0;
    first_valid[s] = 0;
    first_log[s]   = '0;
    last_valid[s]  = 0;
    last_log[s]    = '0;
  endtask

  task automatic model_event(input bit ce, input bit ue, input int s, input logic [LOG_W-1:0] log_value);
    if (!(ce || ue) || s >= SOURCES) begin
      if (ue) exp_int_ue++;
      return;
    end
    if (ce && ce_count[s] < 16'hFFFF) ce_count[s]++;
    if (ue && ue_count[s] < 16'hFFFF) ue_count[s]++;
    if (!first_valid[s]) begin
      first_valid[s] = 1;
      first_log[s]   = log_value;
    end
    last_valid[s] = 1;
    last_log[s]   = log_value;
    if (ce && ce_count[s] > threshold) exp_int_ce++;
    if (ue) exp_int_ue++;
  endtask

  function automatic logic [31:0] entry_word(input bit valid, input logic [LOG_W-1:0] value);
    logic [31:0] word = '0;
    word[7:0]   = value[7:0];
    word[10:8]  = value[10:8];
    word[11]    = value[11];
    word[13:12] = value[LOG_W-1-:2];
    word[31]    = valid;
    return word;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (int_ce[WITH_ECC]) seen_int_ce++;
      if (int_ue[WITH_ECC]) seen_int_ue++;
      if (int_ce[NO_ECC] || int_ue[NO_ECC]) fail("interrupt from the build without ECC");
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================
  task automatic reg_write(input int addr, input logic [31:0] data);
    @(negedge clk);
    xreg_addr  = addr[`SCD_APB_ADDR_W-1:0];
    xreg_wdata = data;
    ecc_reg_wr = 1'b1;
    @(negedge clk);
    ecc_reg_wr = 1'b0;
  endtask

  task automatic reg_check(input int addr, input logic [31:0] expected, input string what);
    @(negedge clk);
    xreg_addr = addr[`SCD_APB_ADDR_W-1:0];
    #1;
    if (hit[WITH_ECC] !== 1'b1 || rdata[WITH_ECC] !== expected) begin
      fail($sformatf("%s: 0x%03x read 0x%08x hit %0b, expected 0x%08x", what, addr,
                     rdata[WITH_ECC], hit[WITH_ECC], expected));
    end
    if (hit[NO_ECC] !== 1'b0 || rdata[NO_ECC] !== 32'd0) fail("build without ECC decodes");
  endtask

  task automatic check_all(input string what);
    for (int s = 0; s < SOURCES; s++) begin
      int base = `SCD_REG_ECC_SRC0 + s * `SCD_ECC_SRC_STRIDE;
      reg_check(base + `SCD_ECC_CNT_OFS, {ue_count[s][15:0], ce_count[s][15:0]}, what);
      reg_check(base + `SCD_ECC_FIRST_OFS, entry_word(first_valid[s], first_log[s]), what);
      reg_check(base + `SCD_ECC_FIRST_ADDR_OFS, first_log[s][LOG_W-3-:32], what);
      reg_check(base + `SCD_ECC_LAST_OFS, entry_word(last_valid[s], last_log[s]), what);
      reg_check(base + `SCD_ECC_LAST_ADDR_OFS, last_log[s][LOG_W-3-:32], what);
    end
    reg_check(`SCD_REG_ECC_CE_THRESH, threshold, what);
    reg_check(`SCD_REG_ECC_CLEAR, 32'd0, what);
  endtask

  // every word of the window outside the listed registers misses
  task automatic check_decode();
    for (int addr = 'h300; addr < 'h380; addr += 4) begin
      bit listed = (addr == `SCD_REG_ECC_CLEAR) || (addr == `SCD_REG_ECC_CE_THRESH);
      if (addr < `SCD_REG_ECC_SRC0 + SOURCES * `SCD_ECC_SRC_STRIDE)
        listed = ((addr - 'h300) % `SCD_ECC_SRC_STRIDE) <= `SCD_ECC_LAST_ADDR_OFS;
      @(negedge clk);
      xreg_addr = addr[`SCD_APB_ADDR_W-1:0];
      #1;
      if (hit[WITH_ECC] !== listed) fail($sformatf("0x%03x hit %0b", addr, hit[WITH_ECC]));
      if (!listed && rdata[WITH_ECC] !== 32'd0) fail($sformatf("0x%03x miss reads data", addr));
    end
    for (int addr = 'h380; addr < 'h400; addr += 4) begin
      @(negedge clk);
      xreg_addr = addr[`SCD_APB_ADDR_W-1:0];
      #1;
      if (hit[WITH_ECC] !== 1'b0) fail($sformatf("scrubber word 0x%03x decoded by the log", addr));
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic random_events(input int count, input int clear_pct);
    for (int n = 0; n < count; n++) begin
      bit               ce = $urandom_range(0, 1);
      bit               ue = !ce && $urandom_range(0, 2) == 0;
      int               s = $urandom_range(0, 3);
      logic [LOG_W-1:0] value = {$urandom, $urandom};
      bit               clear_now = $urandom_range(0, 99) < clear_pct;
      logic [31:0]      clear_bits = $urandom_range(0, 7);
      value[11] = ue;
      @(negedge clk);
      ecc_ce     = ce;
      ecc_ue     = ue;
      ecc_src    = 2'(s);
      ecc_log    = value;
      ecc_reg_wr = clear_now;
      xreg_addr  = `SCD_REG_ECC_CLEAR;
      xreg_wdata = clear_bits;
      // a clear applies before the event of the same clock
      if (clear_now) for (int c = 0; c < SOURCES; c++) if (clear_bits[c]) model_clear(c);
      model_event(ce, ue, s, value);
      @(negedge clk);
      ecc_ce     = 1'b0;
      ecc_ue     = 1'b0;
      ecc_reg_wr = 1'b0;
      if ($urandom_range(0, 3) == 0) @(negedge clk);
    end
    repeat (3) @(negedge clk);
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    check_all("reset");
    check_decode();

    random_events(400, 0);
    check_all("events");

    random_events(600, 10);
    check_all("events with clears");

    // threshold: only counts above it raise ECC_CE
    reg_write(`SCD_REG_ECC_CLEAR, 32'h7);
    for (int s = 0; s < SOURCES; s++) model_clear(s);
    reg_write(`SCD_REG_ECC_CE_THRESH, 32'hFFFF_0005);
    threshold = 5;
    random_events(300, 3);
    check_all("threshold 5");

    // saturation of both counts on one source
    @(negedge clk);
    ecc_src = 2'd2;
    ecc_ce  = 1'b1;
    ecc_log = '1;
    repeat (65540) begin
      model_event(1, 0, 2, '1);
      @(negedge clk);
    end
    ecc_ce = 1'b0;
    ecc_ue = 1'b1;
    repeat (65540) begin
      model_event(0, 1, 2, '1);
      @(negedge clk);
    end
    ecc_ue = 1'b0;
    repeat (3) @(negedge clk);
    check_all("saturation");

    if (seen_int_ce != exp_int_ce) fail($sformatf("%0d ECC_CE events, expected %0d", seen_int_ce, exp_int_ce));
    if (seen_int_ue != exp_int_ue) fail($sformatf("%0d ECC_UE events, expected %0d", seen_int_ue, exp_int_ue));

    // reset clears logs and the threshold
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    check_all("after reset");

    if (errors != 0) begin
      $display("TEST tb_ecc_log FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("tb_ecc_log: %0d ECC_CE and %0d ECC_UE events", exp_int_ce, exp_int_ue);
    $display("TEST tb_ecc_log PASS");
    $finish;
  end

endmodule
