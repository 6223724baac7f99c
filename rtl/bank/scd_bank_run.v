// ============================================================================
// scd_bank_run.v : read run count, run wait and record hold
// ============================================================================
`include "scd_defs.vh"

module scd_bank_run #(
    parameter RANKS  = 2,
    parameter RD_RUN = `SCD_RD_RUN
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // derived delays
    input  wire [                  9:0] d_rdlat0,
    input  wire [                  9:0] d_rdlat1,
    input  wire [                  9:0] d_run_01,
    input  wire [                  9:0] d_run_10,
    // placed reads
    input  wire [      `SCD_PHASES-1:0] c_phase,
    input  wire                         c_rank,
    input  wire                         c_write,
    input  wire [      `SCD_PHASES-1:0] m_phase,
    input  wire                         m_rank,
    input  wire                         m_rd,
    // read tag records of the data path
    input  wire                         rd_tag_full,
    input  wire                         rd_tag_one,
    // legal read phases per rank
    output wire [RANKS*`SCD_PHASES-1:0] run_mask,
    output wire [RANKS*`SCD_PHASES-1:0] run_hint
);

  localparam NP = `SCD_PHASES;
  localparam END_W = 10;
  localparam COUNT_W = $clog2(RD_RUN + 1);
  localparam [END_W-1:0] FOUR = 4;
  localparam [COUNT_W-1:0] ONE = 1;
  localparam [COUNT_W-1:0] FULL = RD_RUN;
  localparam [9:0] RUN_SAME = 10'd5;

  // ==========================================================================
  // Placed read
  // ==========================================================================
  wire c_rd = (|c_phase) & ~c_write;
  wire rd_placed = c_rd | m_rd;

  // one-hot rank and phase of the placed read
  wire [RANKS*NP-1:0] c_pick;
  wire [RANKS*NP-1:0] m_pick;

  genvar g;
  generate
    for (g = 0; g < RANKS; g = g + 1) begin : g_pick
      assign c_pick[g*NP+:NP] = c_phase & {NP{~c_write & (c_rank == g)}};
      assign m_pick[g*NP+:NP] = m_phase & {NP{m_rd & (m_rank == g)}};
    end
  endgenerate

  // ==========================================================================
  // Run state
  // ==========================================================================
  // end_reg is the nominal end of the last burst in CK from phase 0 of the
  // current clock. count_reg is zero once no read can continue the run.
  reg  [  END_W-1:0] end_reg;
  reg  [COUNT_W-1:0] count_reg;

  wire [  END_W-1:0] rdlat     [0:1];

  assign rdlat[0] = d_rdlat0;
  assign rdlat[1] = d_rdlat1;

  // Nominal starts of every rank and phase and their match with the end
  // come from registers only, so the placed read just selects them.
  reg     [   END_W-1:0] start;
  reg     [RANKS*NP-1:0] hit;
  reg     [   END_W-1:0] start_sel;
  integer                r;
  integer                q;

  always @(*) begin
    start     = {END_W{1'b0}};
    hit       = {RANKS * NP{1'b0}};
    start_sel = {END_W{1'b0}};
    for (r = 0; r < RANKS; r = r + 1) begin
      for (q = 0; q < NP; q = q + 1) begin
        start = rdlat[r] + q[END_W-1:0];
        hit[r*NP+q] = (start == end_reg);
        start_sel = start_sel | (start & {END_W{c_pick[r*NP+q] | m_pick[r*NP+q]}});
      end
    end
  end

  wire joined = (|((c_pick | m_pick) & hit)) & (count_reg != {COUNT_W{1'b0}});
  wire count_last = (count_reg == FULL - ONE);
  wire run_full = rd_placed & (joined ? count_last : (FULL == ONE));
  wire [COUNT_W-1:0] count_new = joined ? count_reg + ONE : ONE;
  wire end_near = end_reg < FOUR;

  always @(posedge clk) begin
    if (!rst_n) begin
      end_reg   <= {END_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else if (rd_placed) begin
      end_reg   <= start_sel;
      count_reg <= count_new;
    end else if (end_near) begin
      end_reg   <= {END_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      end_reg <= end_reg - FOUR;
    end
  end

  // ==========================================================================
  // Record hold
  // ==========================================================================
  // The hold is registered to keep the data path flags off the placement
  // path. It acts on flags one clock old, which miss the reads placed in
  // the last two clocks, and the data path flags full with one record
  // still free to cover them.
  reg rd_placed_reg;
  reg tag_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_placed_reg <= 1'b0;
      tag_hold_reg  <= 1'b0;
    end else begin
      rd_placed_reg <= rd_placed;
      tag_hold_reg  <= rd_tag_full | (rd_tag_one & (rd_placed | rd_placed_reg));
    end
  end

  // ==========================================================================
  // Wait after a full run, one timer per rank
  // ==========================================================================
  genvar t;
  generate
    for (t = 0; t < RANKS; t = t + 1) begin : g_rank
      localparam [0:0] RB = t;

      // Both loads are formed for each lane and the rank of the placed read
      // picks one, so the rank stays out of the adders.
      wire [9:0] other_delay = RB ? d_run_01 : d_run_10;
      wire [19:0] c_both_rem;
      wire [2*NP-1:0] c_both_mask;
      wire [2*NP-1:0] c_both_soon;
      wire [19:0] m_both_rem;
      wire [2*NP-1:0] m_both_mask;
      wire [2*NP-1:0] m_both_soon;

      scd_bank_delay #(
          .WIDTH(10),
          .COUNT(2)
      ) u_c_delay (
          .delay({other_delay, RUN_SAME}),
          .phase(c_phase),
          .rem  (c_both_rem),
          .mask (c_both_mask),
          .soon (c_both_soon)
      );

      scd_bank_delay #(
          .WIDTH(10),
          .COUNT(2)
      ) u_m_delay (
          .delay({other_delay, RUN_SAME}),
          .phase(m_phase),
          .rem  (m_both_rem),
          .mask (m_both_mask),
          .soon (m_both_soon)
      );

      wire c_same = (c_rank == RB);
      wire m_same = (m_rank == RB);
      wire [9:0] c_rem = c_same ? c_both_rem[9:0] : c_both_rem[19:10];
      wire [NP-1:0] c_mask = c_same ? c_both_mask[NP-1:0] : c_both_mask[2*NP-1:NP];
      wire [NP-1:0] c_soon = c_same ? c_both_soon[NP-1:0] : c_both_soon[2*NP-1:NP];
      wire [9:0] m_rem = m_same ? m_both_rem[9:0] : m_both_rem[19:10];
      wire [NP-1:0] m_mask = m_same ? m_both_mask[NP-1:0] : m_both_mask[2*NP-1:NP];
      wire [NP-1:0] m_soon = m_same ? m_both_soon[NP-1:0] : m_both_soon[2*NP-1:NP];

      wire [NP-1:0] wait_mask;

      scd_bank_timer #(
          .WIDTH(10)
      ) u_timer (
          .clk   (clk),
          .rst_n (rst_n),
          .a_upd (run_full & c_rd),
          .a_rem (c_rem),
          .a_mask(c_mask),
          .a_soon(c_soon),
          .b_upd (run_full & ~c_rd),
          .b_rem (m_rem),
          .b_mask(m_mask),
          .b_soon(m_soon),
          .r_upd (1'b0),
          .r_rem (10'd0),
          .r_mask({NP{1'b1}}),
          .r_soon({NP{1'b1}}),
          .mask  (wait_mask),
          .soon  (run_hint[t*NP+:NP])
      );

      assign run_mask[t*NP+:NP] = wait_mask & {NP{~tag_hold_reg}};
    end
  endgenerate

endmodule
