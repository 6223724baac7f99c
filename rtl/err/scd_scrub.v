// ============================================================================
// scd_scrub.v : patrol scrubber address walk
// ============================================================================
`include "scd_defs.vh"
`include "scd_regs_defs.vh"

module scd_scrub #(
    parameter ECC_EN = 1
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [  `SCD_CFG_MAP_W-1:0] cfg_map,
    /* verilator lint_off UNUSEDSIGNAL */  // ECC and TWO_RANKS only
    input  wire [     `SCD_FEAT_W-1:0] cfg_feat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        traffic_ok,
    input  wire                        m_scrub_ready,
    input  wire                        ecc_reg_wr,
    /* verilator lint_off UNUSEDSIGNAL */  // word addresses, fields in the low bits
    input  wire [ `SCD_APB_ADDR_W-1:0] xreg_addr,
    input  wire [                31:0] xreg_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                        m_scrub_valid,
    output wire [`SCD_LINE_ADDR_W-1:0] m_scrub_addr,
    output wire [                31:0] scrub_reg_rdata,
    output wire                        scrub_reg_hit
);

  localparam ADDR_W = `SCD_LINE_ADDR_W;
  localparam POS_W = `SCD_MAP_POS_W;
  localparam FIELDS = `SCD_MAP_FIELD_ROW + `SCD_ROW_W;
  localparam INTERVAL_W = 24;
  localparam PASSES_W = 16;

  generate
    if (ECC_EN != 0) begin : g_scrub

      // ======================================================================
      // Registers
      // ======================================================================
      localparam [`SCD_APB_ADDR_W-1:0] CTRL_ADDR = `SCD_REG_SCRUB_CTRL;
      localparam [`SCD_APB_ADDR_W-1:0] INTERVAL_ADDR = `SCD_REG_SCRUB_INTERVAL;
      localparam [`SCD_APB_ADDR_W-1:0] LINE_ADDR = `SCD_REG_SCRUB_LINE;
      localparam [`SCD_APB_ADDR_W-1:0] STATUS_ADDR = `SCD_REG_SCRUB_STATUS;

      wire [`SCD_APB_ADDR_W-3:0] word;
      reg                        enable_reg;
      reg  [     INTERVAL_W-1:0] interval_reg;

      assign word = xreg_addr[`SCD_APB_ADDR_W-1:2];

      always @(posedge clk) begin
        if (!rst_n) begin
          enable_reg   <= 1'b0;
          interval_reg <= `SCD_SCRUB_INTERVAL_RESET;
        end else if (ecc_reg_wr) begin
          if (word == CTRL_ADDR[`SCD_APB_ADDR_W-1:2]) begin
            enable_reg <= xreg_wdata[`SCD_SCRUB_CTRL_ENABLE];
          end
          if (word == INTERVAL_ADDR[`SCD_APB_ADDR_W-1:2]) begin
            interval_reg <= xreg_wdata[`SCD_SCRUB_INTERVAL_CLOCKS];
          end
        end
      end

      // ======================================================================
      // Walked fields
      // ======================================================================
      // A field takes part in the walk when the map places it on a line
      // address bit. The rank bit takes part only with two ranks.
      wire [FIELDS-1:0] used;

      genvar field;
      for (field = 0; field < FIELDS; field = field + 1) begin : g_used
        wire [POS_W-1:0] position = cfg_map[8*field+:POS_W];

        if (field == `SCD_MAP_FIELD_RANK) begin : g_rank
          assign used[field] = (position < ADDR_W) && cfg_feat[`SCD_FEAT_TWO_RANKS];
        end else begin : g_other
          assign used[field] = (position < ADDR_W);
        end
      end

      // ======================================================================
      // Walk
      // ======================================================================
      // The unused bits are forced to one so that the carry passes over
      // them, which steps through the used fields only.
      reg  [  FIELDS-1:0] walk_reg;
      reg  [PASSES_W-1:0] passes_reg;
      wire [    FIELDS:0] walk_sum;
      wire [  FIELDS-1:0] walk_next;
      wire                walk_wrap;

      assign walk_sum  = {1'b0, walk_reg | ~used} + 1'b1;
      assign walk_next = walk_sum[FIELDS-1:0] & used;
      assign walk_wrap = walk_sum[FIELDS];

      // ======================================================================
      // Line address
      // ======================================================================
      reg     [ADDR_W-1:0] line_addr;
      reg     [ADDR_W-1:0] line_addr_reg;
      integer              bit_index;
      integer              field_index;

      always @(*) begin
        line_addr = {ADDR_W{1'b0}};
        for (bit_index = 0; bit_index < ADDR_W; bit_index = bit_index + 1) begin
          for (field_index = 0; field_index < FIELDS; field_index = field_index + 1) begin
            if (used[field_index] && (cfg_map[8*field_index+:POS_W] == bit_index[POS_W-1:0]) &&
                walk_reg[field_index]) begin
              line_addr[bit_index] = 1'b1;
            end
          end
        end
      end

      // ======================================================================
      // Request timing
      // ======================================================================
      // The line address is registered, so a request waits at least two
      // clocks after the previous grant for the address of the next line.
      // The timer counts on past the interval while traffic is closed, so a
      // larger interval written meanwhile still counts from the grant.
      localparam [INTERVAL_W-1:0] MIN_INTERVAL = 2;

      reg  [INTERVAL_W-1:0] timer_reg;
      reg                   pending_reg;
      wire                  grant;
      wire                  timer_done;
      wire                  timer_full;
      wire                  scrub_on;

      assign scrub_on   = enable_reg && cfg_feat[`SCD_FEAT_ECC];
      assign grant      = pending_reg && m_scrub_ready;
      assign timer_done = (timer_reg >= interval_reg) && (timer_reg >= MIN_INTERVAL);
      assign timer_full = &timer_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          walk_reg      <= {FIELDS{1'b0}};
          passes_reg    <= {PASSES_W{1'b0}};
          line_addr_reg <= {ADDR_W{1'b0}};
          timer_reg     <= {INTERVAL_W{1'b0}};
          pending_reg   <= 1'b0;
        end else begin
          line_addr_reg <= line_addr;

          if (grant) begin
            walk_reg <= walk_next;
            if (walk_wrap && (passes_reg != {PASSES_W{1'b1}})) begin
              passes_reg <= passes_reg + 1'b1;
            end
          end

          if (grant || !scrub_on) begin
            timer_reg <= {INTERVAL_W{1'b0}};
          end else if (!pending_reg && !timer_full) begin
            timer_reg <= timer_reg + 1'b1;
          end

          if (grant || !scrub_on) begin
            pending_reg <= 1'b0;
          end else if (timer_done && traffic_ok) begin
            pending_reg <= 1'b1;
          end
        end
      end

      assign m_scrub_valid = pending_reg;
      assign m_scrub_addr  = line_addr_reg;

      // ======================================================================
      // Read mux
      // ======================================================================
      reg [31:0] rdata;
      reg        hit;

      always @(*) begin
        rdata = 32'd0;
        hit   = 1'b1;
        case (word)
          CTRL_ADDR[`SCD_APB_ADDR_W-1:2]:     rdata[`SCD_SCRUB_CTRL_ENABLE] = enable_reg;
          INTERVAL_ADDR[`SCD_APB_ADDR_W-1:2]: rdata[`SCD_SCRUB_INTERVAL_CLOCKS] = interval_reg;
          LINE_ADDR[`SCD_APB_ADDR_W-1:2]:     rdata = line_addr_reg[31:0];
          STATUS_ADDR[`SCD_APB_ADDR_W-1:2]: begin
            rdata[`SCD_SCRUB_STATUS_ADDR_HI] = line_addr_reg[ADDR_W-1:32];
            rdata[`SCD_SCRUB_STATUS_PENDING] = pending_reg;
            rdata[`SCD_SCRUB_STATUS_PASSES]  = passes_reg;
          end
          default:                            hit = 1'b0;
        endcase
      end

      assign scrub_reg_rdata = rdata;
      assign scrub_reg_hit   = hit;

    end else begin : g_no_scrub
      // ECC built out: no scrubber, and the window decodes nothing
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused = &{1'b0, clk, rst_n, cfg_map, cfg_feat, traffic_ok, m_scrub_ready, ecc_reg_wr,
                      xreg_addr, xreg_wdata};
      /* verilator lint_on UNUSEDSIGNAL */

      assign m_scrub_valid   = 1'b0;
      assign m_scrub_addr    = {ADDR_W{1'b0}};
      assign scrub_reg_rdata = 32'd0;
      assign scrub_reg_hit   = 1'b0;
    end
  endgenerate

endmodule
