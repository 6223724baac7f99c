// ============================================================================
// tb_scrub.sv : patrol scrubber unit testbench
// ============================================================================
`timescale 1ns / 1ps
`include "scd_defs.vh"
`include "scd_regs_defs.vh"

module tb_scrub;

  localparam int ADDR_W = `SCD_LINE_ADDR_W;
  localparam int FIELDS = `SCD_MAP_FIELD_ROW + `SCD_ROW_W;
  localparam int INSTANCES = 2;
  localparam int WITH_ECC = 0;
  localparam int NO_ECC = 1;

  // ==========================================================================
  // Clock, reset and stimulus
  // ==========================================================================
  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic [ `SCD_CFG_MAP_W-1:0] cfg_map = '0;
  logic [    `SCD_FEAT_W-1:0] cfg_feat = '0;
  logic                       traffic_ok = 1'b0;
  logic                       ecc_reg_wr = 1'b0;
  logic [`SCD_APB_ADDR_W-1:0] xreg_addr = '0;
  logic [               31:0] xreg_wdata = '0;
  int                         ready_pct = 100;
  logic                       scrub_ready = 1'b0;

  logic                       scrub_valid[INSTANCES];
  logic [         ADDR_W-1:0] scrub_addr [INSTANCES];
  logic [               31:0] rdata      [INSTANCES];
  logic                       hit        [INSTANCES];

  always #5 clk = ~clk;

  scd_scrub #(
      .ECC_EN(1)
  ) u_scrub (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_map        (cfg_map),
      .cfg_feat       (cfg_feat),
      .traffic_ok     (traffic_ok),
      .m_scrub_ready  (scrub_ready && scrub_valid[WITH_ECC]),
      .ecc_reg_wr     (ecc_reg_wr),
      .xreg_addr      (xreg_addr),
      .xreg_wdata     (xreg_wdata),
      .m_scrub_valid  (scrub_valid[WITH_ECC]),
      .m_scrub_addr   (scrub_addr[WITH_ECC]),
      .scrub_reg_rdata(rdata[WITH_ECC]),
      .scrub_reg_hit  (hit[WITH_ECC])
  );

  scd_scrub #(
      .ECC_EN(0)
  ) u_no_scrub (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_map        (cfg_map),
      .cfg_feat       (cfg_feat),
      .traffic_ok     (traffic_ok),
      .m_scrub_ready  (1'b1),
      .ecc_reg_wr     (ecc_reg_wr),
      .xreg_addr      (xreg_addr),
      .xreg_wdata     (xreg_wdata),
      .m_scrub_valid  (scrub_valid[NO_ECC]),
      .m_scrub_addr   (scrub_addr[NO_ECC]),
      .scrub_reg_rdata(rdata[NO_ECC]),
      .scrub_reg_hit  (hit[NO_ECC])
  );

  int errors = 0;
  int cycles = 0;
  int watchdog_cycles = 2000000;

  task automatic fail(input string message);
    errors++;
    $display("ERROR @%0t: %s", $time, message);
    if ($test$plusargs("first_error_fatal")) $fatal(1, "stopped at the first error");
    if (errors > 20) begin
      $display("TEST tb_scrub FAIL: too many errors");
      $fatal(1);
    end
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog_cycles) begin
      $display("TEST tb_scrub FAIL: watchdog expired");
      $fatal(1);
    end
    if (rst_n && (scrub_valid[NO_ECC] || hit[NO_ECC])) fail("scrubber active without ECC");
  end

  // ==========================================================================
  // Address map and its inverse
  // ==========================================================================
  int position[FIELDS];

  task automatic set_map(input int positions[FIELDS]);
    cfg_map = '0;
    for (int k = 0; k < FIELDS; k++) begin
      position[k] = positions[k];
      cfg_map[8*k+:6] = 6'(positions[k]);
    end
  endtask

  // DRAM coordinate of a line as the arbiter maps it, as one vector of the
  // map fields; a field at a constant position reads 0
  function automatic logic [FIELDS-1:0] coordinate(input logic [ADDR_W-1:0] line, input bit two_ranks);
    logic [FIELDS-1:0] value = '0;
    for (int k = 0; k < FIELDS; k++) begin
      if (position[k] < ADDR_W) value[k] = line[position[k]];
    end
    if (!two_ranks) value[`SCD_MAP_FIELD_RANK] = 1'b0;
    return value;
  endfunction

  function automatic int populated_bits(input bit two_ranks);
    int count = 0;
    for (int k = 0; k < FIELDS; k++) begin
      if (position[k] < ADDR_W && (two_ranks || k != `SCD_MAP_FIELD_RANK)) count++;
    end
    return count;
  endfunction

  // ==========================================================================
  // Grant monitor
  // ==========================================================================
  logic [ADDR_W-1:0] granted[$];
  int                last_grant_cycle = -1;
  int                gaps[$];
  int                valid_rise_gap = -1;
  bit                valid_prev = 0;

  always @(negedge clk) scrub_ready = ($urandom_range(0, 99) < ready_pct);

  always @(posedge clk) begin
    if (rst_n && scrub_valid[WITH_ECC]) begin
      if (!valid_prev && last_grant_cycle >= 0) gaps.push_back(cycles - last_grant_cycle);
      if (scrub_ready) begin
        granted.push_back(scrub_addr[WITH_ECC]);
        last_grant_cycle = cycles;
      end
    end
    valid_prev = rst_n && scrub_valid[WITH_ECC] && !scrub_ready;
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

  task automatic reg_read(input int addr, output logic [31:0] data, output bit decoded);
    @(negedge clk);
    xreg_addr = addr[`SCD_APB_ADDR_W-1:0];
    #1;
    data    = rdata[WITH_ECC];
    decoded = hit[WITH_ECC];
  endtask

  task automatic reg_check(input int addr, input logic [31:0] mask, input logic [31:0] expected,
                           input string what);
    logic [31:0] data;
    bit          decoded;
    reg_read(addr, data, decoded);
    if (!decoded || (data & mask) !== expected) begin
      fail($sformatf("%s: 0x%03x read 0x%08x hit %0b, expected 0x%08x", what, addr, data,
                     decoded, expected));
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // One full pass: every populated coordinate once, nothing outside the map.
  task automatic check_pass(input bit two_ranks, input string what);
    int               lines = 1 << populated_bits(two_ranks);
    bit               seen[logic [FIELDS-1:0]];
    logic [31:0]      status;
    bit               decoded;
    int               passes_before;
    reg_read(`SCD_REG_SCRUB_STATUS, status, decoded);
    passes_before = status[31:16];
    granted.delete();
    while (granted.size() < lines + 1) @(posedge clk);
    for (int i = 0; i < lines; i++) begin
      logic [FIELDS-1:0] c = coordinate(granted[i], two_ranks);
      for (int b = 0; b < ADDR_W; b++) begin
        bit mapped = 0;
        for (int k = 0; k < FIELDS; k++)
          if (position[k] == b && (two_ranks || k != `SCD_MAP_FIELD_RANK)) mapped = 1;
        if (!mapped && granted[i][b]) fail($sformatf("%s: line 0x%0h sets unmapped bit %0d", what, granted[i], b));
      end
      if (seen.exists(c)) fail($sformatf("%s: coordinate 0x%0h visited twice", what, c));
      seen[c] = 1;
    end
    if (seen.size() != lines) fail($sformatf("%s: %0d coordinates, expected %0d", what, seen.size(), lines));
    if (granted[lines] !== granted[0]) fail($sformatf("%s: second pass starts at 0x%0h", what, granted[lines]));
    reg_read(`SCD_REG_SCRUB_STATUS, status, decoded);
    if (status[31:16] != passes_before + 1 && status[31:16] != passes_before + 2)
      fail($sformatf("%s: PASSES %0d after one pass from %0d", what, status[31:16], passes_before));
  endtask

  initial begin
    int seed = 1;
    int positions[FIELDS];
    logic [31:0] data;
    bit decoded;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    // a small scattered map: 11 populated bits with two ranks
    for (int k = 0; k < FIELDS; k++) positions[k] = 63;
    positions[`SCD_MAP_FIELD_RANK]   = 20;
    positions[`SCD_MAP_FIELD_BG]     = 1;
    positions[`SCD_MAP_FIELD_BG+1]   = 0;
    positions[`SCD_MAP_FIELD_BA]     = 9;
    positions[`SCD_MAP_FIELD_BA+1]   = 5;
    positions[`SCD_MAP_FIELD_COL]    = 2;
    positions[`SCD_MAP_FIELD_COL+1]  = 3;
    positions[`SCD_MAP_FIELD_COL+2]  = 4;
    positions[`SCD_MAP_FIELD_ROW]    = 33;
    positions[`SCD_MAP_FIELD_ROW+1]  = 12;
    positions[`SCD_MAP_FIELD_ROW+2]  = 34;
    positions[`SCD_MAP_FIELD_ROW+3]  = 13;
    set_map(positions);
    cfg_feat[`SCD_FEAT_ECC]       = 1'b1;
    cfg_feat[`SCD_FEAT_TWO_RANKS] = 1'b1;
    traffic_ok = 1'b1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // reset values, decode, and no request while disabled
    reg_check(`SCD_REG_SCRUB_CTRL, '1, 32'd0, "CTRL reset");
    reg_check(`SCD_REG_SCRUB_INTERVAL, '1, 32'd4096, "INTERVAL reset");
    reg_check(`SCD_REG_SCRUB_LINE, '1, 32'd0, "LINE reset");
    reg_check(`SCD_REG_SCRUB_STATUS, '1, 32'd0, "STATUS reset");
    for (int addr = 'h300; addr < 'h400; addr += 4) begin
      reg_read(addr, data, decoded);
      if (decoded != (addr >= 'h380 && addr <= 'h38C)) fail($sformatf("0x%03x decode %0b", addr, decoded));
    end
    repeat (100) @(posedge clk);
    if (granted.size() != 0) fail("request while disabled");

    // interval: the next request follows a grant after INTERVAL + 2 clocks
    reg_write(`SCD_REG_SCRUB_INTERVAL, 32'd40);
    reg_check(`SCD_REG_SCRUB_INTERVAL, '1, 32'd40, "INTERVAL");
    reg_write(`SCD_REG_SCRUB_CTRL, 32'd1);
    gaps.delete();
    while (gaps.size() < 5) @(posedge clk);
    foreach (gaps[i]) if (gaps[i] != 42) fail($sformatf("request %0d clocks after a grant", gaps[i]));

    // a larger interval written while traffic is closed still counts from
    // the previous grant
    gaps.delete();
    while (gaps.size() == 0) @(posedge clk);
    @(negedge clk);
    traffic_ok = 1'b0;
    repeat (80) @(posedge clk);
    reg_write(`SCD_REG_SCRUB_INTERVAL, 32'd200);
    traffic_ok = 1'b1;
    gaps.delete();
    while (gaps.size() == 0) @(posedge clk);
    if (gaps[0] != 202) fail($sformatf("request %0d clocks after a grant, interval raised to 200", gaps[0]));

    // full passes with two ranks, then one rank, under back-pressure
    reg_write(`SCD_REG_SCRUB_INTERVAL, 32'd0);
    ready_pct = 60;
    check_pass(1, "two ranks");
    cfg_feat[`SCD_FEAT_TWO_RANKS] = 1'b0;
    repeat (4) @(posedge clk);
    check_pass(0, "one rank");

    // no request while lines may not be granted or with ECC off
    traffic_ok = 1'b0;
    repeat (10) @(posedge clk);
    granted.delete();
    repeat (200) @(posedge clk);
    if (granted.size() > 1) fail("requests while traffic is closed");
    traffic_ok = 1'b1;
    cfg_feat[`SCD_FEAT_ECC] = 1'b0;
    repeat (10) @(posedge clk);
    granted.delete();
    repeat (200) @(posedge clk);
    if (granted.size() > 1) fail("requests with ECC off");
    cfg_feat[`SCD_FEAT_ECC] = 1'b1;

    // disable keeps the position, and SCRUB_LINE shows the next line
    reg_write(`SCD_REG_SCRUB_CTRL, 32'd0);
    repeat (10) @(posedge clk);
    granted.delete();
    reg_read(`SCD_REG_SCRUB_LINE, data, decoded);
    reg_write(`SCD_REG_SCRUB_CTRL, 32'd1);
    while (granted.size() == 0) @(posedge clk);
    if (granted[0][31:0] !== data) fail($sformatf("first line 0x%0h after enable, SCRUB_LINE 0x%0h", granted[0], data));

    // a request that waited past the range of the 24-bit interval while
    // traffic was closed is raised as soon as traffic opens
    reg_write(`SCD_REG_SCRUB_INTERVAL, 32'd4096);
    traffic_ok = 1'b0;
    reg_write(`SCD_REG_SCRUB_CTRL, 32'd0);
    reg_write(`SCD_REG_SCRUB_CTRL, 32'd1);
    granted.delete();
    watchdog_cycles += 1 << 24;
    #(((1 << 24) + 100) * 10);
    if (granted.size() != 0) fail("request while traffic is closed");
    @(negedge clk);
    traffic_ok = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    if (!scrub_valid[WITH_ECC] && granted.size() == 0)
      fail("no request within 3 clocks of traffic opening after a long wait");

    // reset stops the walk
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    granted.delete();
    repeat (300) @(posedge clk);
    if (granted.size() != 0) fail("request after reset");

    if (errors != 0) begin
      $display("TEST tb_scrub FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST tb_scrub PASS");
    $finish;
  end

endmodule
