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
  localparam PTR_W = $clog2(LINE_DEPTH);
  localparam COUNT_W = $clog2(LINE_DEPTH + 1);
  localparam STAGE_LINES = 2;

  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [COUNT_W-1:0] count_reg;

  wire               push = queue_write && queue_s_ready;
  wire               pop = queue_pop && queue_m_valid;
  wire [ LINE_W-1:0] line_word = {line_dbi_n, line_data};

  assign queue_s_ready = (count_reg != LINE_DEPTH[COUNT_W-1:0]);
  assign queue_m_valid = (count_reg != {COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop && !push) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Line store
  // The free line at the write pointer is written in every clock with space
  // and a push only moves the pointer, so the late push decision drives no
  // data enable. A line written while the head stage has room is never read
  // from the store.
  wire [ PTR_W-1:0] fill_addr = rd_ptr_reg + {{(PTR_W - 2) {1'b0}}, 2'd2};
  wire              fill_read = (count_reg > STAGE_LINES[COUNT_W-1:0]);
  wire [LINE_W-1:0] fill_ram_data;
  wire              store_write;

  scd_ram_1r1w #(
      .DEPTH(LINE_DEPTH),
      .WIDTH(LINE_W)
  ) u_store (
      .clk    (clk),
      .wr_en  (store_write),
      .wr_addr(wr_ptr_reg),
      .wr_data(line_word),
      .rd_en  (fill_read),
      .rd_addr(fill_addr),
      .rd_data(fill_ram_data)
  );

  // Head stage
  // The two oldest lines are also held in flops, at the low pointer bit,
  // so the head is read in the clock of its pointer. While fewer than two
  // lines wait, the line at the write pointer is written into the stage
  // as into the store. A pop refills the freed stage line in the next clock
  // with the line two places behind the old head, read from the store in
  // the clock of the pop. That line is written into the store in the same
  // clock when exactly two lines wait, so a copy of the line is kept for
  // that case.
  reg  [LINE_W-1:0] stage0_reg;
  reg  [LINE_W-1:0] stage1_reg;
  reg  [LINE_W-1:0] fill_line_reg;
  reg               fill_reg;
  reg               fill_bypass_reg;

  wire              stage_write = (count_reg < STAGE_LINES[COUNT_W-1:0]);
  wire              fill_bypass = (count_reg == STAGE_LINES[COUNT_W-1:0]);

  assign store_write = queue_s_ready && !stage_write;
  wire [LINE_W-1:0] fill_data = fill_bypass_reg ? fill_line_reg : fill_ram_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg        <= 1'b0;
      fill_bypass_reg <= 1'b0;
    end else begin
      fill_reg        <= pop;
      fill_bypass_reg <= fill_bypass;
    end
  end

  always @(posedge clk) begin
    if (fill_bypass) begin
      fill_line_reg <= line_word;
    end
    if (stage_write && !wr_ptr_reg[0]) begin
      stage0_reg <= line_word;
    end else if (fill_reg && rd_ptr_reg[0]) begin
      stage0_reg <= fill_data;
    end
    if (stage_write && wr_ptr_reg[0]) begin
      stage1_reg <= line_word;
    end else if (fill_reg && !rd_ptr_reg[0]) begin
      stage1_reg <= fill_data;
    end
  end

  wire [LINE_W-1:0] queue_m_data = rd_ptr_reg[0] ? stage1_reg : stage0_reg;

  // ==========================================================================
  // Released line data
  // ==========================================================================
  // An older record waiting means the queue head is next, otherwise the line
  // completing now. Both are known before the walk, so the data is steered by
  // registers and only rel_valid depends on the words.
  assign rel_data  = rel_exists ? queue_m_data[0+:WORDS*DATA_W] : line_data;
  assign rel_dbi_n = rel_exists ? queue_m_data[WORDS*DATA_W+:WORDS*MASK_W] : line_dbi_n;

endmodule
