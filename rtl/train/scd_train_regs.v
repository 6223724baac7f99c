// ============================================================================
// scd_train_regs.v : training registers, results and failure codes
// ============================================================================
`include "scd_defs.vh"

module scd_train_regs #(
    parameter RANKS = 2
) (
    input wire clk,
    input wire rst_n,

    // register window
    input  wire                       trn_reg_wr,
    input  wire [`SCD_APB_ADDR_W-1:0] xreg_addr,
    input  wire [               31:0] xreg_wdata,
    output reg  [               31:0] trn_reg_rdata,
    output reg                        trn_reg_hit,

    // configuration
    output reg  [ 1:0] rank_en_reg,
    output reg  [ 3:0] step_en_reg,
    output reg  [ 1:0] apply_reg,
    input  wire [ 1:0] apply_taken,
    output reg  [31:0] cfg0_reg,
    output reg  [31:0] cfg1_reg,
    output reg  [31:0] cfg2_reg,
    output reg  [31:0] wait0_reg,
    output reg  [31:0] wait1_reg,
    output reg  [ 7:0] pattern_reg,
    output reg  [31:0] wpat_reg,

    // results from the sweeps
    input wire                   res_rank,
    input wire [            8:0] lane_wr_mask,
    input wire [            1:0] lane_wr_field,
    input wire [        9*8-1:0] lane_wr_value,
    input wire [  `SCD_DQ_W-1:0] rdq_wr_mask,
    input wire [`SCD_DQ_W*8-1:0] rdq_wr_value,

    // result read port of the tap writer
    input  wire       rd_rank,
    input  wire [1:0] rd_field,
    input  wire       rd_rdq,
    input  wire [6:0] rd_index,
    output wire [7:0] rd_value,

    // failure codes
    input wire           fail_clear,
    input wire           fail_wr,
    input wire [    1:0] fail_step,
    input wire [    8:0] fail_mask,
    input wire [9*3-1:0] fail_code,

    // status
    input wire       stat_busy,
    input wire       stat_done,
    input wire [1:0] stat_step,
    input wire       stat_rank
);

  // ==========================================================================
  // Offsets
  // ==========================================================================
  localparam [11:0] OFS_CTRL = 12'h400;
  localparam [11:0] OFS_CFG0 = 12'h404;
  localparam [11:0] OFS_CFG1 = 12'h408;
  localparam [11:0] OFS_CFG2 = 12'h40C;
  localparam [11:0] OFS_WAIT0 = 12'h410;
  localparam [11:0] OFS_WAIT1 = 12'h414;
  localparam [11:0] OFS_PATTERN = 12'h418;
  localparam [11:0] OFS_WPAT = 12'h41C;
  localparam [11:0] OFS_STATUS = 12'h420;

  localparam [31:0] RESET_CFG0 = 32'h023F_043F;
  localparam [31:0] RESET_CFG1 = 32'h0002_3200;
  localparam [31:0] RESET_WAIT0 = 32'h003C_3C0A;
  localparam [31:0] RESET_WAIT1 = 32'h0004_4040;
  localparam [7:0] RESET_PATTERN = 8'h55;
  localparam [31:0] RESET_WPAT = 32'h3CC3_AA55;

  localparam LANES = `SCD_DQ_BYTES;
  localparam BITS = `SCD_DQ_W;
  localparam LANE_W = 30;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  wire [3:0] lane_index = xreg_addr[5:2];
  wire [4:0] quad_index = xreg_addr[6:2];
  wire in_fail = (xreg_addr[11:5] == 7'b0100_010) && (xreg_addr[1:0] == 2'b00);
  wire in_lane = (xreg_addr[11:7] == 5'b0101_0) && (lane_index < 4'd9) && (xreg_addr[1:0] == 2'b00);
  wire in_rdq = (xreg_addr[11:8] == 4'h6) && (quad_index < 5'd18) && (xreg_addr[1:0] == 2'b00);
  wire addr_rank_lane = xreg_addr[6];
  wire addr_rank_rdq = xreg_addr[7];
  wire addr_rank_fail = xreg_addr[4];
  wire rank_ok_lane = (RANKS > 1) || !addr_rank_lane;
  wire rank_ok_rdq = (RANKS > 1) || !addr_rank_rdq;
  wire rank_ok_fail = (RANKS > 1) || !addr_rank_fail;

  // ==========================================================================
  // Control and configuration
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      rank_en_reg <= 2'b00;
      step_en_reg <= 4'b0000;
      apply_reg   <= 2'b00;
      cfg0_reg    <= RESET_CFG0;
      cfg1_reg    <= RESET_CFG1;
      cfg2_reg    <= 32'd0;
      wait0_reg   <= RESET_WAIT0;
      wait1_reg   <= RESET_WAIT1;
      pattern_reg <= RESET_PATTERN;
      wpat_reg    <= RESET_WPAT;
    end else begin
      apply_reg <= apply_reg & ~apply_taken;
      if (trn_reg_wr) begin
        case (xreg_addr)
          OFS_CTRL: begin
            rank_en_reg <= xreg_wdata[1:0];
            step_en_reg <= xreg_wdata[5:2];
            apply_reg   <= (apply_reg & ~apply_taken) | xreg_wdata[9:8];
          end
          OFS_CFG0:    cfg0_reg <= xreg_wdata & 32'h0FFF_FFFF;
          OFS_CFG1:    cfg1_reg <= xreg_wdata & 32'h00FF_3F3F;
          OFS_CFG2:    cfg2_reg <= xreg_wdata & 32'h0333_FFFF;
          OFS_WAIT0:   wait0_reg <= xreg_wdata & 32'h00FF_FFFF;
          OFS_WAIT1:   wait1_reg <= xreg_wdata & 32'h00FF_FFFF;
          OFS_PATTERN: pattern_reg <= xreg_wdata[7:0];
          OFS_WPAT:    wpat_reg <= xreg_wdata;
          default:     ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================
  reg [LANE_W-1:0] lane_reg[0:2*LANES-1];
  reg [       7:0] rdq_reg [ 0:2*BITS-1];

  genvar g;
  generate
    for (g = 0; g < 2 * LANES; g = g + 1) begin : g_lane
      localparam LANE = g % LANES;
      localparam RANK_ONE = (g >= LANES);
      wire host_wr = trn_reg_wr && in_lane && rank_ok_lane && (addr_rank_lane == RANK_ONE)
                     && ({28'd0, lane_index} == LANE);
      wire sweep_wr = lane_wr_mask[LANE] && (res_rank == RANK_ONE);
      wire [7:0] value = lane_wr_value[LANE*8+:8];

      always @(posedge clk) begin
        if (!rst_n) begin
          lane_reg[g] <= {LANE_W{1'b0}};
        end else if (sweep_wr) begin
          case (lane_wr_field)
            2'd0:    lane_reg[g][7:0] <= value;
            2'd1:    lane_reg[g][15:8] <= value;
            2'd2:    lane_reg[g][23:16] <= value;
            default: lane_reg[g][29:24] <= value[5:0];
          endcase
        end else if (host_wr) begin
          lane_reg[g] <= xreg_wdata[LANE_W-1:0];
        end
      end
    end

    for (g = 0; g < 2 * BITS; g = g + 1) begin : g_rdq
      localparam BIT = g % BITS;
      localparam RANK_ONE = (g >= BITS);
      wire host_wr = trn_reg_wr && in_rdq && rank_ok_rdq && (addr_rank_rdq == RANK_ONE)
                     && ({27'd0, quad_index} == BIT / 4);

      always @(posedge clk) begin
        if (!rst_n) begin
          rdq_reg[g] <= 8'd0;
        end else if (rdq_wr_mask[BIT] && (res_rank == RANK_ONE)) begin
          rdq_reg[g] <= rdq_wr_value[BIT*8+:8];
        end else if (host_wr) begin
          rdq_reg[g] <= xreg_wdata[(BIT%4)*8+:8];
        end
      end
    end
  endgenerate

  // Tap writer read port
  wire [4:0] lane_slot = (rd_rank ? 5'd9 : 5'd0) + {1'b0, rd_index[3:0]};
  wire [7:0] rdq_slot = (rd_rank ? 8'd72 : 8'd0) + {1'b0, rd_index};
  reg  [7:0] lane_field;

  always @(*) begin
    case (rd_field)
      2'd0:    lane_field = lane_reg[lane_slot][7:0];
      2'd1:    lane_field = lane_reg[lane_slot][15:8];
      2'd2:    lane_field = lane_reg[lane_slot][23:16];
      default: lane_field = {2'b00, lane_reg[lane_slot][29:24]};
    endcase
  end

  assign rd_value = rd_rdq ? rdq_reg[rdq_slot] : lane_field;

  // ==========================================================================
  // Failure codes, rank r step s at 4r + s
  // ==========================================================================
  // The codes of a step are replaced when its last sweep ends rather than
  // cleared when it starts, so a step ended by a halt leaves them as they were.
  reg     [9*3-1:0] fail_reg  [0:7];
  reg     [    2:0] fail_slot;
  integer           lane;

  always @(*) begin
    fail_slot = {stat_rank, fail_step};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (lane = 0; lane < 8; lane = lane + 1) begin
        fail_reg[lane] <= {9 * 3{1'b0}};
      end
    end else if (fail_clear || fail_wr) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (fail_wr && fail_mask[lane] && (fail_clear || (fail_reg[fail_slot][lane*3+:3] == 3'd0))) begin
          fail_reg[fail_slot][lane*3+:3] <= fail_code[lane*3+:3];
        end else if (fail_clear) begin
          fail_reg[fail_slot][lane*3+:3] <= 3'd0;
        end
      end
    end
  end

  wire [1:0] rank_failed;
  assign rank_failed[0] = |{fail_reg[0], fail_reg[1], fail_reg[2], fail_reg[3]};
  assign rank_failed[1] = |{fail_reg[4], fail_reg[5], fail_reg[6], fail_reg[7]};

  // ==========================================================================
  // Read decode
  // ==========================================================================
  wire [4:0] read_lane_slot = (addr_rank_lane ? 5'd9 : 5'd0) + {1'b0, lane_index};
  wire [7:0] read_rdq_slot = (addr_rank_rdq ? 8'd72 : 8'd0) + {1'b0, quad_index, 2'b00};

  always @(*) begin
    trn_reg_hit   = 1'b1;
    trn_reg_rdata = 32'd0;
    case (xreg_addr)
      OFS_CTRL:    trn_reg_rdata = {26'd0, step_en_reg, rank_en_reg};
      OFS_CFG0:    trn_reg_rdata = cfg0_reg;
      OFS_CFG1:    trn_reg_rdata = cfg1_reg;
      OFS_CFG2:    trn_reg_rdata = cfg2_reg;
      OFS_WAIT0:   trn_reg_rdata = wait0_reg;
      OFS_WAIT1:   trn_reg_rdata = wait1_reg;
      OFS_PATTERN: trn_reg_rdata = {24'd0, pattern_reg};
      OFS_WPAT:    trn_reg_rdata = wpat_reg;
      OFS_STATUS:
      trn_reg_rdata = {25'd0, stat_rank, stat_step, rank_failed, stat_done, stat_busy};
      default: begin
        if (in_fail && rank_ok_fail) begin
          trn_reg_rdata = {5'd0, fail_reg[{addr_rank_fail, xreg_addr[3:2]}]};
        end else if (in_lane && rank_ok_lane) begin
          trn_reg_rdata = {2'd0, lane_reg[read_lane_slot]};
        end else if (in_rdq && rank_ok_rdq) begin
          trn_reg_rdata = {
            rdq_reg[read_rdq_slot+8'd3],
            rdq_reg[read_rdq_slot+8'd2],
            rdq_reg[read_rdq_slot+8'd1],
            rdq_reg[read_rdq_slot]
          };
        end else begin
          trn_reg_hit = 1'b0;
        end
      end
    endcase
  end

endmodule
