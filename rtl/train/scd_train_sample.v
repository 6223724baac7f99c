// ============================================================================
// scd_train_sample.v : training sample issue and read collection
// ============================================================================
`include "scd_defs.vh"

module scd_train_sample (
    input wire                  clk,
    input wire                  rst_n,
    input wire [           4:0] state,
    input wire [           1:0] step,
    input wire                  rank,
    input wire                  restart_take,
    input wire                  mnt_fire,
    input wire [`SCD_CMD_W-1:0] mnt_cmd,
    input wire                  m_cap_valid,
    input wire [           3:0] samples,
    input wire [           7:0] cap_timeout,
    input wire [           7:0] rd_timeout,

    // slot bus and maintenance reads
    input wire [           `SCD_PHASES-1:0] slot_valid,
    input wire [`SCD_PHASES*`SCD_CMD_W-1:0] slot_cmd,
    input wire [           `SCD_PHASES-1:0] slot_rank,
    input wire [`SCD_PHASES*`SCD_SRC_W-1:0] slot_src,
    input wire                              mrd_valid,
    input wire [            `SCD_SRC_W-1:0] mrd_src,

    // sequencer terms
    output wire mrd_hit,
    output reg  slot_rd,
    output wire last_sample,
    output wire write_half,
    output wire cap_end,
    output wire collect_end,
    output wire cap_req
);

  `include "scd_train_defs.vh"

  reg     [3:0] issued_reg;
  reg           write_half_reg;
  reg     [7:0] timer_reg;
  reg     [4:0] read_out_reg;
  reg           cap_req_reg;
  integer       p;

  // ==========================================================================
  // Slot bus watch for the gate capture
  // ==========================================================================
  always @(*) begin
    slot_rd = 1'b0;
    for (p = 0; p < `SCD_PHASES; p = p + 1) begin
      if (slot_valid[p] && (slot_src[p*`SCD_SRC_W+:`SCD_SRC_W] == `SCD_SRC_TRAIN)
          && (slot_cmd[p*`SCD_CMD_W+:`SCD_CMD_W] == `SCD_CMD_RD) && (slot_rank[p] == rank)) begin
        slot_rd = 1'b1;
      end
    end
  end

  wire read_fire = mnt_fire && (mnt_cmd == `SCD_CMD_RD);
  wire mrd_ours = mrd_hit && (read_out_reg != 5'd0);
  wire drained = (read_out_reg == 5'd0) || ((read_out_reg == 5'd1) && mrd_ours);

  assign mrd_hit     = mrd_valid && (mrd_src == `SCD_SRC_TRAIN);
  assign last_sample = ({1'b0, issued_reg} + 5'd1 >= {1'b0, samples});
  assign write_half  = write_half_reg;
  assign cap_end     = m_cap_valid || (timer_reg == 8'd0);
  assign collect_end = drained || (timer_reg == 8'd0);
  assign cap_req     = cap_req_reg;

  // ==========================================================================
  // Samples of one point
  // ==========================================================================
  // Missing bursts count as failing samples, so the collection ends when the
  // timer runs out.
  always @(posedge clk) begin
    if (!rst_n) begin
      issued_reg     <= 4'd0;
      write_half_reg <= 1'b0;
      timer_reg      <= 8'd0;
      read_out_reg   <= 5'd0;
      cap_req_reg    <= 1'b0;
    end else begin
      cap_req_reg <= 1'b0;

      // Outstanding maintenance reads
      if (read_fire && !mrd_ours) begin
        read_out_reg <= read_out_reg + 5'd1;
      end else if (!read_fire && mrd_ours) begin
        read_out_reg <= read_out_reg - 5'd1;
      end

      if (restart_take) begin
        read_out_reg   <= 5'd0;
        issued_reg     <= 4'd0;
        write_half_reg <= 1'b0;
      end else begin
        case (state)
          ST_NEXT: issued_reg <= 4'd0;

          ST_TAP: begin
            issued_reg     <= 4'd0;
            write_half_reg <= 1'b0;
          end

          ST_ISSUE: begin
            timer_reg <= rd_timeout;
            case (step)
              STEP_WLVL: begin
                cap_req_reg <= 1'b1;
                timer_reg   <= cap_timeout;
              end
              STEP_GATE: ;
              STEP_DESKEW: begin
                if (mnt_fire) begin
                  issued_reg <= issued_reg + 4'd1;
                end
              end
              default: begin
                if (mnt_fire) begin
                  write_half_reg <= !write_half_reg;
                  if (write_half_reg) begin
                    issued_reg <= issued_reg + 4'd1;
                  end
                end
              end
            endcase
          end

          ST_SLOT: begin
            if (slot_rd) begin
              cap_req_reg <= 1'b1;
              timer_reg   <= cap_timeout;
            end
          end

          ST_CAP: begin
            if (cap_end) begin
              issued_reg <= issued_reg + 4'd1;
              timer_reg  <= rd_timeout;
            end else begin
              timer_reg <= timer_reg - 8'd1;
            end
          end

          ST_COLLECT: begin
            if (!drained) begin
              if (timer_reg == 8'd0) begin
                read_out_reg <= 5'd0;
              end else if (mrd_ours) begin
                timer_reg <= rd_timeout;
              end else begin
                timer_reg <= timer_reg - 8'd1;
              end
            end
          end

          ST_SWEEP_END: begin
            issued_reg     <= 4'd0;
            write_half_reg <= 1'b0;
          end

          default: ;
        endcase
      end
    end
  end

endmodule
