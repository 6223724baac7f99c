// ============================================================================
// scd_datapath_tag.v : read schedule, word check and line release
// ============================================================================
`include "scd_defs.vh"

module scd_datapath_tag #(
    parameter RD_ENTRIES = 64,
    parameter WR_ENTRIES = 48,
    parameter TAG_DEPTH  = 32,
    parameter LINE_DEPTH = 16
) (
    input wire clk,
    input wire rst_n,

    input wire [`SCD_CFG_DFI_W-1:0] cfg_dfi,
    /* verilator lint_off UNUSEDSIGNAL */  // parity window only
    input wire [`SCD_CFG_ERR_W-1:0] cfg_err,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [   `SCD_TIME_W-1:0] err_now,

    // Request information from insert
    input wire                        info_wr_en,
    input wire                        info_wr_write,
    /* verilator lint_off UNUSEDSIGNAL */  // upper bits unused in small builds
    input wire [      `SCD_IDX_W-1:0] info_wr_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ `SCD_REQ_PORT_W-1:0] info_wr_port,
    input wire [ `SCD_ROB_SLOT_W-1:0] info_wr_slot,
    input wire [`SCD_LINE_ADDR_W-1:0] info_wr_addr,

    // Slot bus
    input wire [           `SCD_PHASES-1:0] slot_valid,
    input wire [`SCD_PHASES*`SCD_CMD_W-1:0] slot_cmd,
    input wire [           `SCD_PHASES-1:0] slot_rank,
    input wire [`SCD_PHASES*`SCD_SRC_W-1:0] slot_src,
    input wire [`SCD_PHASES*`SCD_TAG_W-1:0] slot_tag,

    // Read words, one per phase, from the DFI input register
    input wire [      `SCD_PHASES-1:0] s_rword_valid,
    input wire [     `SCD_BURST_W-1:0] s_rword_data,
    input wire [`SCD_BURST_MASK_W-1:0] s_rword_dbi_n,

    // Discard and quiet time from the error unit
    input wire                   rd_discard_valid,
    input wire                   rd_discard_all,
    input wire [`SCD_TIME_W-1:0] rd_discard_since,
    input wire                   rd_quiet,

    // Released line, combinational
    output wire                         rel_valid,
    output wire [                  2:0] rel_kind,
    output wire [       `SCD_IDX_W-1:0] rel_entry,
    output wire [  `SCD_REQ_PORT_W-1:0] rel_port,
    output wire [  `SCD_ROB_SLOT_W-1:0] rel_slot,
    output wire [ `SCD_LINE_ADDR_W-1:0] rel_addr,
    output wire [       `SCD_SRC_W-1:0] rel_src,
    output wire [     `SCD_BURST_W-1:0] rel_data,
    output wire [`SCD_BURST_MASK_W-1:0] rel_dbi_n,
    output wire                         word_busy,
    output wire                         rel_busy,

    // Information lookups, combinational
    /* verilator lint_off UNUSEDSIGNAL */  // upper index bits are unused in small builds
    input  wire [     `SCD_IDX_W-1:0] fwd_info_entry,
    input  wire [     `SCD_IDX_W-1:0] fail_info_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`SCD_REQ_PORT_W-1:0] fwd_info_port,
    output wire [`SCD_ROB_SLOT_W-1:0] fwd_info_slot,
    output wire [`SCD_REQ_PORT_W-1:0] fail_info_port,
    output wire [`SCD_ROB_SLOT_W-1:0] fail_info_slot,
    output wire [`SCD_REQ_PORT_W-1:0] fail_info_wr_port,

    // Faults
    output reg                   rd_fault_valid,
    output reg  [`SCD_RDF_W-1:0] rd_fault_kind,
    output reg                   rd_fault_rank,
    output reg  [`SCD_TAG_W-1:0] rd_fault_tag,
    output reg  [`SCD_SRC_W-1:0] rd_fault_src,
    output wire                  rd_timing_err,
    output wire                  rd_inflight,

    // Record room for the bank unit's read placement
    output reg rd_tag_full,
    output reg rd_tag_one
);

  // ==========================================================================
  // Fields
  // ==========================================================================
  localparam PHASES = `SCD_PHASES;
  localparam CLOCK_W = 10;
  localparam CK_W = CLOCK_W + 2;
  localparam TIME_W = `SCD_TIME_W;
  localparam PTR_W = $clog2(TAG_DEPTH);

  wire [7:0] par_win = cfg_err[`SCD_ERR_PAR_WIN];

  function automatic at_or_after_time;
    input [TIME_W-1:0] x;
    input [TIME_W-1:0] y;
    reg [TIME_W-1:0] diff;
    begin
      diff             = x - y;
      at_or_after_time = !diff[TIME_W-1];
    end
  endfunction

  function automatic discard_hit;
    input [TIME_W-1:0] issued;
    input event_valid;
    input event_all;
    input [TIME_W-1:0] since;
    begin
      discard_hit = event_valid && (event_all || at_or_after_time(issued, since));
    end
  endfunction

  // ==========================================================================
  // Request information
  // ==========================================================================
  wire [`SCD_TAG_W-1:0] rel_tag;

  scd_datapath_tag_info #(
      .RD_ENTRIES(RD_ENTRIES),
      .WR_ENTRIES(WR_ENTRIES)
  ) u_info (
      .clk              (clk),
      .info_wr_en       (info_wr_en),
      .info_wr_write    (info_wr_write),
      .info_wr_entry    (info_wr_entry),
      .info_wr_port     (info_wr_port),
      .info_wr_slot     (info_wr_slot),
      .info_wr_addr     (info_wr_addr),
      .rel_tag          (rel_tag),
      .rel_src          (rel_src),
      .rel_kind         (rel_kind),
      .rel_entry        (rel_entry),
      .rel_port         (rel_port),
      .rel_slot         (rel_slot),
      .rel_addr         (rel_addr),
      .fwd_info_entry   (fwd_info_entry),
      .fail_info_entry  (fail_info_entry),
      .fwd_info_port    (fwd_info_port),
      .fwd_info_slot    (fwd_info_slot),
      .fail_info_port   (fail_info_port),
      .fail_info_slot   (fail_info_slot),
      .fail_info_wr_port(fail_info_wr_port)
  );

  // ==========================================================================
  // Issue stage
  // ==========================================================================
  wire                  fault_now;
  wire [   CLOCK_W-1:0] now;
  wire                  fault_hold;
  wire                  cap_valid;
  wire                  issue_valid;
  wire [      CK_W-1:0] issue_first;
  wire [      CK_W-1:0] issue_last;
  wire [    TIME_W-1:0] issue_time;
  wire                  issue_rank;
  wire [`SCD_SRC_W-1:0] issue_src;
  wire [`SCD_TAG_W-1:0] issue_tag;
  wire                  issue_discard;

  scd_datapath_tag_issue #(
      .CLOCK_W(CLOCK_W)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_dfi         (cfg_dfi),
      .err_now         (err_now),
      .slot_valid      (slot_valid),
      .slot_cmd        (slot_cmd),
      .slot_rank       (slot_rank),
      .slot_src        (slot_src),
      .slot_tag        (slot_tag),
      .rd_discard_valid(rd_discard_valid),
      .rd_discard_all  (rd_discard_all),
      .rd_discard_since(rd_discard_since),
      .rd_quiet        (rd_quiet),
      .fault_now       (fault_now),
      .now             (now),
      .fault_hold      (fault_hold),
      .cap_valid       (cap_valid),
      .issue_valid     (issue_valid),
      .issue_first     (issue_first),
      .issue_last      (issue_last),
      .issue_time      (issue_time),
      .issue_rank      (issue_rank),
      .issue_src       (issue_src),
      .issue_tag       (issue_tag),
      .issue_discard   (issue_discard)
  );

  // ==========================================================================
  // Read records
  // ==========================================================================
  // Records leave the word stage in order at word_ptr and are released in
  // order at rel_ptr. Pointers carry one wrap bit.
  reg [CK_W-1:0] rec_first_mem[0:TAG_DEPTH-1];
  reg [CK_W-1:0] rec_last_mem[0:TAG_DEPTH-1];
  reg [TIME_W-1:0] rec_time_mem[0:TAG_DEPTH-1];
  reg [TAG_DEPTH-1:0] rec_rank_reg;
  reg [`SCD_SRC_W-1:0] rec_src_mem[0:TAG_DEPTH-1];
  reg [`SCD_TAG_W-1:0] rec_tag_mem[0:TAG_DEPTH-1];
  reg [TAG_DEPTH-1:0] rec_discard_reg;
  reg [TAG_DEPTH-1:0] rec_line_reg;

  reg [PTR_W:0] tail_ptr_reg;
  reg [PTR_W:0] word_ptr_reg;
  reg [PTR_W:0] rel_ptr_reg;
  reg [PTR_W:0] open_ptr_reg;

  wire [PTR_W:0] head_ptr = word_ptr_reg;
  wire [PTR_W:0] next_ptr = word_ptr_reg + 1'b1;
  wire [PTR_W-1:0] head_index = head_ptr[PTR_W-1:0];
  wire [PTR_W-1:0] next_index = next_ptr[PTR_W-1:0];
  wire [PTR_W-1:0] rel_index = rel_ptr_reg[PTR_W-1:0];
  wire [PTR_W-1:0] tail_index = tail_ptr_reg[PTR_W-1:0];

  wire head_exists = (head_ptr != tail_ptr_reg);
  wire next_exists = head_exists && (next_ptr != tail_ptr_reg);
  wire rel_exists = (rel_ptr_reg != word_ptr_reg);
  wire tag_full = (tail_ptr_reg == {~rel_ptr_reg[PTR_W], rel_ptr_reg[PTR_W-1:0]});
  wire tag_overflow = issue_valid && tag_full;

  // ==========================================================================
  // Head and next records
  // ==========================================================================
  // The walk reads the head and next records from registers, loaded from the
  // pointer of the next clock, so no record select lies on the walk path.
  // Every candidate is taken from the issue stage when its slot is written
  // in the same clock, and the registers always equal the stored records.
  localparam REC_W = 2 * CK_W + TIME_W + 1 + `SCD_SRC_W + `SCD_TAG_W;

  reg  [     REC_W-1:0] head_rec_reg;
  reg  [     REC_W-1:0] next_rec_reg;
  reg                   head_marked_reg;
  reg                   next_marked_reg;

  wire [      CK_W-1:0] head_first;
  wire [      CK_W-1:0] head_last;
  wire [    TIME_W-1:0] head_time;
  wire                  head_rank;
  wire [`SCD_SRC_W-1:0] head_src;
  wire [`SCD_TAG_W-1:0] head_tag;
  wire [      CK_W-1:0] next_first;
  wire [      CK_W-1:0] next_last;
  wire [    TIME_W-1:0] next_time;
  wire                  next_rank;
  wire [`SCD_SRC_W-1:0] next_src;
  wire [`SCD_TAG_W-1:0] next_tag;

  assign {head_first, head_last, head_time, head_rank, head_src, head_tag} = head_rec_reg;
  assign {next_first, next_last, next_time, next_rank, next_src, next_tag} = next_rec_reg;

  wire ev_head = discard_hit(head_time, rd_discard_valid, rd_discard_all, rd_discard_since);
  wire ev_next = discard_hit(next_time, rd_discard_valid, rd_discard_all, rd_discard_since);
  wire ev_rel = discard_hit(
      rec_time_mem[rel_index], rd_discard_valid, rd_discard_all, rd_discard_since
  );

  // Records two and three ahead, and the first two for reset
  wire [PTR_W-1:0] ahead_index = next_index + 1'b1;
  wire [PTR_W-1:0] beyond_index = ahead_index + 1'b1;
  wire [PTR_W-1:0] first_index = {PTR_W{1'b0}};
  wire [PTR_W-1:0] second_index = {{(PTR_W - 1) {1'b0}}, 1'b1};

  function [REC_W-1:0] stored_rec;
    input [PTR_W-1:0] index;
    stored_rec = {
      rec_first_mem[index],
      rec_last_mem[index],
      rec_time_mem[index],
      rec_rank_reg[index],
      rec_src_mem[index],
      rec_tag_mem[index]
    };
  endfunction

  wire [REC_W-1:0] issue_rec = {
    issue_first, issue_last, issue_time, issue_rank, issue_src, issue_tag
  };
  wire [REC_W-1:0] ahead_rec = stored_rec(ahead_index);
  wire [REC_W-1:0] beyond_rec = stored_rec(beyond_index);
  wire [REC_W-1:0] first_rec = stored_rec(first_index);
  wire [REC_W-1:0] second_rec = stored_rec(second_index);

  wire ev_ahead = discard_hit(
      rec_time_mem[ahead_index], rd_discard_valid, rd_discard_all, rd_discard_since
  );
  wire ev_beyond = discard_hit(
      rec_time_mem[beyond_index], rd_discard_valid, rd_discard_all, rd_discard_since
  );

  // Same-clock writes
  wire head_write = issue_valid && (tail_index == head_index);
  wire next_write = issue_valid && (tail_index == next_index);
  wire ahead_write = issue_valid && (tail_index == ahead_index);
  wire beyond_write = issue_valid && (tail_index == beyond_index);
  wire first_write = issue_valid && (tail_index == first_index);
  wire second_write = issue_valid && (tail_index == second_index);

  wire [REC_W-1:0] head_rec_new = head_write ? issue_rec : head_rec_reg;
  wire [REC_W-1:0] next_rec_new = next_write ? issue_rec : next_rec_reg;
  wire [REC_W-1:0] ahead_rec_new = ahead_write ? issue_rec : ahead_rec;
  wire [REC_W-1:0] beyond_rec_new = beyond_write ? issue_rec : beyond_rec;

  // ==========================================================================
  // Word walk
  // ==========================================================================
  reg [2:0] count_reg;
  reg late_reg;

  // A line that finds the release queue full, or a read that finds the
  // record store full, is dropped and reported in the next clock.
  reg spill_reg;
  reg spill_rank_reg;
  reg [`SCD_TAG_W-1:0] spill_tag_reg;
  reg [`SCD_SRC_W-1:0] spill_src_reg;

  // A burst that ended in phase 3 with a kept line in its run
  reg line_end_reg;

  // The current run holds a kept line
  reg run_open_reg;

  // A kept line that ended in phase 3 and started after its first CK
  reg late_end_reg;
  reg late_rank_reg;
  reg [`SCD_TAG_W-1:0] late_tag_reg;
  reg [`SCD_SRC_W-1:0] late_src_reg;

  // Walk per discard outcome
  // The discard compare of this clock starts at a late input, so the walk
  // runs for each outcome of the head and next compares and the compares
  // only select the result.
  localparam CASES = 4;
  localparam RESULT_W = 3 + 1 + 2 + 1 + 1 + 2 + 1 + 1 + 2 * `SCD_TAG_W + 2 * `SCD_SRC_W +
      1 + `SCD_RDF_W + 1;

  wire [CASES*RESULT_W-1:0] walk_results;
  reg  [      RESULT_W-1:0] walk_result;

  genvar outcome;
  generate
    for (outcome = 0; outcome < CASES; outcome = outcome + 1) begin : g_walk
      wire [           2:0] case_count;
      wire                  case_late;
      wire [           1:0] case_ends;
      wire                  case_complete;
      wire                  case_complete_discard;
      wire [           1:0] case_complete_phase;
      wire                  case_late_ended;
      wire                  case_late_rank;
      wire [`SCD_TAG_W-1:0] case_late_tag;
      wire [`SCD_SRC_W-1:0] case_late_src;
      wire                  case_fault_now;
      wire [`SCD_RDF_W-1:0] case_fault_kind;
      wire                  case_fault_rank;
      wire [`SCD_TAG_W-1:0] case_fault_tag;
      wire [`SCD_SRC_W-1:0] case_fault_src;

      scd_datapath_tag_walk #(
          .CLOCK_W(CLOCK_W)
      ) u_walk (
          .now             (now),
          .s_rword_valid   (s_rword_valid),
          .head_exists     (head_exists),
          .head_first      (head_first),
          .head_last       (head_last),
          .head_discard    (head_marked_reg || ((outcome & 1) != 0)),
          .head_rank       (head_rank),
          .head_tag        (head_tag),
          .head_src        (head_src),
          .next_exists     (next_exists),
          .next_first      (next_first),
          .next_last       (next_last),
          .next_discard    (next_marked_reg || ((outcome & 2) != 0)),
          .next_rank       (next_rank),
          .next_tag        (next_tag),
          .next_src        (next_src),
          .count_prev      (count_reg),
          .late_prev       (late_reg),
          .line_end_prev   (line_end_reg),
          .run_open        (run_open_reg),
          .late_end_prev   (late_end_reg),
          .late_rank_prev  (late_rank_reg),
          .late_tag_prev   (late_tag_reg),
          .late_src_prev   (late_src_reg),
          .spill           (spill_reg),
          .spill_rank      (spill_rank_reg),
          .spill_tag       (spill_tag_reg),
          .spill_src       (spill_src_reg),
          .rd_quiet        (rd_quiet),
          .fault_hold      (fault_hold),
          .count           (case_count),
          .late            (case_late),
          .ends            (case_ends),
          .complete        (case_complete),
          .complete_discard(case_complete_discard),
          .complete_phase  (case_complete_phase),
          .late_ended      (case_late_ended),
          .late_rank       (case_late_rank),
          .late_tag        (case_late_tag),
          .late_src        (case_late_src),
          .fault_now       (case_fault_now),
          .fault_kind      (case_fault_kind),
          .fault_rank      (case_fault_rank),
          .fault_tag       (case_fault_tag),
          .fault_src       (case_fault_src)
      );

      assign walk_results[outcome*RESULT_W+:RESULT_W] = {
        case_count,
        case_late,
        case_ends,
        case_complete,
        case_complete_discard,
        case_complete_phase,
        case_late_ended,
        case_late_rank,
        case_late_tag,
        case_late_src,
        case_fault_now,
        case_fault_kind,
        case_fault_rank,
        case_fault_tag,
        case_fault_src
      };
    end
  endgenerate

  // Outcome select
  always @(*) begin
    case ({
      ev_next, ev_head
    })
      2'b00:   walk_result = walk_results[0*RESULT_W+:RESULT_W];
      2'b01:   walk_result = walk_results[1*RESULT_W+:RESULT_W];
      2'b10:   walk_result = walk_results[2*RESULT_W+:RESULT_W];
      default: walk_result = walk_results[3*RESULT_W+:RESULT_W];
    endcase
  end

  wire [2:0] count;
  wire late;
  wire [1:0] ends;
  wire complete;
  wire complete_discard;
  /* verilator lint_off UNUSEDSIGNAL */  // for the checker
  wire [1:0] complete_phase;
  /* verilator lint_on UNUSEDSIGNAL */
  wire late_ended;
  wire late_rank;
  wire [`SCD_TAG_W-1:0] late_tag;
  wire [`SCD_SRC_W-1:0] late_src;
  wire [`SCD_RDF_W-1:0] fault_kind;
  wire fault_rank;
  wire [`SCD_TAG_W-1:0] fault_tag;
  wire [`SCD_SRC_W-1:0] fault_src;

  assign {
    count,
    late,
    ends,
    complete,
    complete_discard,
    complete_phase,
    late_ended,
    late_rank,
    late_tag,
    late_src,
    fault_now,
    fault_kind,
    fault_rank,
    fault_tag,
    fault_src
  } = walk_result;

  // ==========================================================================
  // Release
  // ==========================================================================
  // Only the head completes, and its remaining words are contiguous from
  // phase 0, so the phase of a completion follows from count_reg alone.
  wire [1:0] line_phase = 2'd3 - count_reg[1:0];

  // A line leaves once its issue time plus the parity window has passed.
  // When no older record waits, a completed line bypasses the queue. A line
  // that ends in phase 3 goes through the queue, because the CK after its
  // fourth word, which shows a burst shifted by a stray word, is checked
  // only in the next clock. A burst from phase 0 is the only one that ends
  // there, so the choice follows from count_reg.
  wire [TIME_W-1:0] rel_age = err_now - rec_time_mem[rel_index];
  wire rel_ready = (rel_age >= {{(TIME_W - 8) {1'b0}}, par_win});
  wire rel_discard = rec_discard_reg[rel_index] || ev_rel || fault_now;
  wire end_in_phase3 = (count_reg == 3'd0);

  // Run hold
  // Back-to-back bursts form a run, and a stray word on the first CK of a
  // run with every burst one CK late matches an on-time run up to its last
  // word. Every kept line from open_ptr_reg on is therefore held until a
  // completed burst is followed by a CK without a word, which moves the
  // boundary past all held lines. The CK after a burst that ends in phase 3
  // is checked in the next clock, where no line can complete.
  wire line_closes = !end_in_phase3 && !s_rword_valid[line_phase+2'd1];
  wire run_close = (line_end_reg && !s_rword_valid[0]) || (complete && line_closes);
  wire rel_open = (rel_ptr_reg == open_ptr_reg) && !run_close;
  wire run_drop = fault_now || (rd_discard_valid && rd_discard_all);

  wire bypass = complete && !rel_exists && line_closes;
  wire line_keep = complete && !complete_discard && !fault_now;
  wire bypass_release = bypass && line_keep && rel_ready;
  wire queue_push = line_keep && !bypass_release;
  wire queue_release = rel_exists && !rel_discard && rec_line_reg[rel_index] && rel_ready &&
      !rel_open;
  wire rel_drop = rel_exists && rel_discard;
  wire rel_pop = queue_release || rel_drop || bypass_release;

  // ==========================================================================
  // Line assembly and queue
  // ==========================================================================
  wire queue_s_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // for the checker
  wire queue_m_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire queue_pop = queue_release || (rel_drop && rec_line_reg[rel_index]);
  wire queue_overflow = queue_push && !queue_s_ready;
  wire queue_write = queue_push && queue_s_ready;

  scd_datapath_tag_line #(
      .LINE_DEPTH(LINE_DEPTH)
  ) u_line (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_rword_data (s_rword_data),
      .s_rword_dbi_n(s_rword_dbi_n),
      .line_phase   (line_phase),
      .queue_write  (queue_write),
      .queue_pop    (queue_pop),
      .queue_s_ready(queue_s_ready),
      .queue_m_valid(queue_m_valid),
      .rel_exists   (rel_exists),
      .rel_data     (rel_data),
      .rel_dbi_n    (rel_dbi_n)
  );

  assign rel_valid = bypass_release || queue_release;
  assign rel_src = rec_src_mem[rel_index];
  assign rel_tag = rec_tag_mem[rel_index];
  assign word_busy = (s_rword_valid != {PHASES{1'b0}}) || rel_exists;

  // A release is possible, ahead of the walk
  assign rel_busy = rel_ready && (rel_exists ? rec_line_reg[rel_index] :
                                              ((s_rword_valid != {PHASES{1'b0}}) && !end_in_phase3));

  // ==========================================================================
  // Record update
  // ==========================================================================
  wire [PTR_W:0] word_ptr_next = word_ptr_reg + {{(PTR_W - 1) {1'b0}}, ends};

  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_ptr_reg    <= {(PTR_W + 1) {1'b0}};
      word_ptr_reg    <= {(PTR_W + 1) {1'b0}};
      rel_ptr_reg     <= {(PTR_W + 1) {1'b0}};
      count_reg       <= 3'd0;
      late_reg        <= 1'b0;
      rec_discard_reg <= {TAG_DEPTH{1'b0}};
      rec_line_reg    <= {TAG_DEPTH{1'b0}};
      open_ptr_reg    <= {(PTR_W + 1) {1'b0}};
      run_open_reg    <= 1'b0;
      spill_reg       <= 1'b0;
      line_end_reg    <= 1'b0;
      late_end_reg    <= 1'b0;
    end else begin
      if (issue_valid && !tag_full) begin
        tail_ptr_reg <= tail_ptr_reg + 1'b1;
      end
      word_ptr_reg <= word_ptr_next;
      rel_ptr_reg  <= rel_ptr_reg + {{PTR_W{1'b0}}, rel_pop};
      count_reg    <= count;
      late_reg     <= late;

      for (slot = 0; slot < TAG_DEPTH; slot = slot + 1) begin
        if (issue_valid && (slot[PTR_W-1:0] == tail_index)) begin
          rec_discard_reg[slot] <= issue_discard;
        end else if (fault_now || discard_hit(
                rec_time_mem[slot], rd_discard_valid, rd_discard_all, rd_discard_since
            )) begin
          rec_discard_reg[slot] <= 1'b1;
        end
      end

      if (issue_valid) begin
        rec_line_reg[tail_index] <= 1'b0;
      end
      if (queue_write) begin
        rec_line_reg[head_index] <= 1'b1;
      end

      // A record dropped at the boundary takes it along, so it never falls
      // behind rel_ptr_reg and an equal compare finds the open run.
      if (run_close) begin
        open_ptr_reg <= word_ptr_next;
      end else if (rel_pop && rel_open) begin
        open_ptr_reg <= open_ptr_reg + 1'b1;
      end

      run_open_reg <= (run_open_reg || line_keep) && !run_close && !run_drop;
      spill_reg <= queue_overflow || tag_overflow;
      line_end_reg <= complete && end_in_phase3 && (run_open_reg || line_keep) && !run_drop;
      late_end_reg <= line_keep && end_in_phase3 && late_ended;
    end
  end

  always @(posedge clk) begin
    if (late_ended) begin
      late_rank_reg <= late_rank;
      late_tag_reg  <= late_tag;
      late_src_reg  <= late_src;
    end
    if (queue_overflow) begin
      spill_rank_reg <= head_rank;
      spill_tag_reg  <= head_tag;
      spill_src_reg  <= head_src;
    end else if (tag_overflow) begin
      spill_rank_reg <= issue_rank;
      spill_tag_reg  <= issue_tag;
      spill_src_reg  <= issue_src;
    end
    if (issue_valid) begin
      rec_first_mem[tail_index] <= issue_first;
      rec_last_mem[tail_index]  <= issue_last;
      rec_time_mem[tail_index]  <= issue_time;
      rec_rank_reg[tail_index]  <= issue_rank;
      rec_src_mem[tail_index]   <= issue_src;
      rec_tag_mem[tail_index]   <= issue_tag;
    end
  end

  // Head and next record load
  // The pointers return to zero under reset, so the registers then follow
  // the first two records.
  wire head_marked_new = head_write ? issue_discard : (head_marked_reg || ev_head || fault_now);
  wire next_marked_new = next_write ? issue_discard : (next_marked_reg || ev_next || fault_now);
  wire ahead_marked_new = ahead_write ? issue_discard :
      (rec_discard_reg[ahead_index] || ev_ahead || fault_now);
  wire beyond_marked_new = beyond_write ? issue_discard :
      (rec_discard_reg[beyond_index] || ev_beyond || fault_now);

  always @(posedge clk) begin
    if (!rst_n) begin
      head_rec_reg    <= first_write ? issue_rec : first_rec;
      next_rec_reg    <= second_write ? issue_rec : second_rec;
      head_marked_reg <= 1'b0;
      next_marked_reg <= 1'b0;
    end else begin
      case (ends)
        2'd0: begin
          head_rec_reg    <= head_rec_new;
          next_rec_reg    <= next_rec_new;
          head_marked_reg <= head_marked_new;
          next_marked_reg <= next_marked_new;
        end
        2'd1: begin
          head_rec_reg    <= next_rec_new;
          next_rec_reg    <= ahead_rec_new;
          head_marked_reg <= next_marked_new;
          next_marked_reg <= ahead_marked_new;
        end
        default: begin
          head_rec_reg    <= ahead_rec_new;
          next_rec_reg    <= beyond_rec_new;
          head_marked_reg <= ahead_marked_new;
          next_marked_reg <= beyond_marked_new;
        end
      endcase
    end
  end

  // ==========================================================================
  // Fault report and occupancy
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_fault_valid <= 1'b0;
      rd_fault_kind  <= `SCD_RDF_MISSING;
      rd_fault_rank  <= 1'b0;
      rd_fault_tag   <= {`SCD_TAG_W{1'b0}};
      rd_fault_src   <= `SCD_SRC_SCHED;
    end else begin
      rd_fault_valid <= fault_now;
      if (fault_now) begin
        rd_fault_kind <= fault_kind;
        rd_fault_rank <= fault_rank;
        rd_fault_tag  <= fault_tag;
        rd_fault_src  <= fault_src;
      end
    end
  end

  assign rd_timing_err = rd_fault_valid;

  // A read counts from its clock on the slot bus, because the halt tests
  // rd_inflight in the first clock of its freeze, before a read placed just
  // ahead of the freeze reaches the issue stage.
  assign rd_inflight = cap_valid || issue_valid || (rel_ptr_reg != tail_ptr_reg);

  // ==========================================================================
  // Record room
  // ==========================================================================
  // Every read from its placement on holds a record until its line is
  // released or dropped. Reads on the slot bus and in the issue stage are
  // counted here. The bank unit registers its hold, so up to two reads it
  // placed are not yet counted when it acts on these flags, and full is
  // raised with one record still free. Both compares are formed ahead of
  // the release, which only selects one.
  localparam [PTR_W+1:0] ONE_LEFT = TAG_DEPTH - 1;
  localparam [PTR_W+1:0] TWO_LEFT = TAG_DEPTH - 2;

  wire [PTR_W:0] stored = tail_ptr_reg - rel_ptr_reg;
  wire [PTR_W+1:0] reserved = {1'b0, stored} + {{(PTR_W + 1) {1'b0}}, issue_valid} +
      {{(PTR_W + 1) {1'b0}}, cap_valid};

  wire full_kept = (reserved >= ONE_LEFT);
  wire full_freed = (reserved > ONE_LEFT);
  wire one_kept = (reserved == TWO_LEFT);
  wire one_freed = (reserved == ONE_LEFT);

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_tag_full <= 1'b0;
      rd_tag_one  <= 1'b0;
    end else begin
      rd_tag_full <= rel_pop ? full_freed : full_kept;
      rd_tag_one  <= rel_pop ? one_freed : one_kept;
    end
  end

endmodule
