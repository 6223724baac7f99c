// ============================================================================
// scd_datapath_tag_line.v : read line assembly and release queue
// ============================================================================
`include "scd_defs.vh"

module scd_datapath_tag_line #(
    parameter LINE_DEPTH = 16
) (
    input wire clk,
    input wire rst_n,

    // Read words, one per phase, from the DFI input register
    input wire [     `SCD_BURST_W-1:0] s_rword_data,
    input wire [`SCD_BURST_MASK_W-1:0] s_rword_dbi_n,

    // Phase in which a head burst would complete in this clock
    input wire [1:0] line_phase,

    // Queue control
    input  wire queue_write,
    input  wire queue_pop,
    output wire queue_s_ready,
    output wire queue_m_valid,

    // Released line, the queue head while an older record waits
    input  wire                         rel_exists,
    output wire [     `SCD_BURST_W-1:0] rel_data,
    output wire [`SCD_BURST_MASK_W-1:0] rel_dbi_n
);

  // ==========================================================================
  // Fields
  // ==========================================================================
  localparam PHASES = `SCD_PHASES;
  localparam WORDS = 4;
  localparam DATA_W = `SCD_PHASE_DATA_W;
  localparam MASK_W = `SCD_PHASE_MASK_W;
  localparam WORD_W = DATA_W + MASK_W;
  localparam LINE_W = WORDS * WORD_W;

  integer                     phase;

  // ==========================================================================
  // Line assembly
  // ==========================================================================
  // The four words of a burst span this clock and the one before, so the
  // line is a window of eight words ending at the completing phase. That
  // phase comes from the burst count register, so the window is steered
  // ahead of the walk.
  reg     [     3*WORD_W-1:0] prev_words_reg;
  reg     [PHASES*WORD_W-1:0] cur_words;
  reg     [       LINE_W-1:0] line;

  always @(*) begin
    for (phase = 0; phase < PHASES; phase = phase + 1) begin
      cur_words[phase*WORD_W+:WORD_W] = {
        s_rword_dbi_n[phase*MASK_W+:MASK_W], s_rword_data[phase*DATA_W+:DATA_W]
      };
    end
    case (line_phase)
      2'd0:    line = {cur_words[0+:WORD_W], prev_words_reg};
      2'd1:    line = {cur_words[0+:2*WORD_W], prev_words_reg[WORD_W+:2*WORD_W]};
      2'd2:    line = {cur_words[0+:3*WORD_W], prev_words_reg[2*WORD_W+:WORD_W]};
      default: line = cur_words;
    endcase
  end

  always @(posedge clk) begin
    prev_words_reg <= cur_words[WORD_W+:3*WORD_W];
  end

  reg [WORDS*DATA_W-1:0] line_data;
  reg [WORDS*MASK_W-1:0] line_dbi_n;

  always @(*) begin
    for (phase = 0; phase < WORDS; phase = phase + 1) begin
      line_data[phase*DATA_W+:DATA_W]  = line[phase*WORD_W+:DATA_W];
      line_dbi_n[phase*MASK_W+:MASK_W] = line[phase*WORD_W+DATA_W+:MASK_W];
    end
  end

  // ==========================================================================
  // Line queue
  // ==========================================================================
  // The free entry at the write pointer is written in every clock and a push
  // only moves the pointer, so the late push decision drives no data enable.
  wire [LINE_W-1:0] queue_m_data;

  scd_fifo #(
      .WIDTH         (LINE_W),
      .DEPTH         (LINE_DEPTH),
      .WRITE_ON_READY(1)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(queue_write),
      .s_ready(queue_s_ready),
      .s_data ({line_dbi_n, line_data}),
      .m_valid(queue_m_valid),
      .m_ready(queue_pop),
      .m_data (queue_m_data),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy is not needed
      .count  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // Released line data
  // ==========================================================================
  // An older record waiting means the queue head is next, otherwise the line
  // completing now. Both are known before the walk, so the data is steered by
  // registers and only rel_valid depends on the words.
  assign rel_data  = rel_exists ? queue_m_data[0+:WORDS*DATA_W] : line_data;
  assign rel_dbi_n = rel_exists ? queue_m_data[WORDS*DATA_W+:WORDS*MASK_W] : line_dbi_n;

endmodule
