// ============================================================================
// scd_axi_port_rd_ret.v : reorder buffer and per-ID R channel return
// ============================================================================
`include "scd_defs.vh"

module scd_axi_port_rd_ret #(
    parameter [`SCD_REQ_PORT_W-1:0] PORT_ID = 3'd0,
    parameter                       WRAP_W  = 4,
    parameter                       BURSTS  = 32,
    parameter                       TAG_W   = 5
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // bursts from the request side, in AR order
    input  wire                       s_burst_valid,
    output wire                       s_burst_ready,
    output wire [          TAG_W-1:0] s_burst_tag,
    input  wire [  `SCD_AXI_ID_W-1:0] s_burst_id,
    input  wire                       s_burst_error,
    input  wire [         WRAP_W-1:0] s_burst_beat,
    input  wire [         WRAP_W-1:0] s_burst_wrap,
    input  wire [ `SCD_AXI_LEN_W-1:0] s_burst_len,
    input  wire                       s_burst_fold,
    // slot reservation, one per line visit, tagged with its burst
    input  wire                       rob_alloc,
    input  wire [          TAG_W-1:0] rob_alloc_tag,
    input  wire                       rob_alloc_last,
    output wire [`SCD_ROB_SLOT_W-1:0] rob_alloc_slot,
    output wire                       rob_space,
    // read return
    input  wire                       rret_valid,
    input  wire [`SCD_REQ_PORT_W-1:0] rret_port,
    input  wire [`SCD_ROB_SLOT_W-1:0] rret_slot,
    input  wire [    `SCD_LINE_W-1:0] rret_data,
    input  wire                       rret_poison,
    // R channel
    output wire [  `SCD_AXI_ID_W-1:0] s_axi_rid,
    output wire [`SCD_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [                1:0] s_axi_rresp,
    output wire                       s_axi_rlast,
    output wire                       s_axi_rvalid,
    input  wire                       s_axi_rready
);

  localparam ID_W = `SCD_AXI_ID_W;
  localparam LEN_W = `SCD_AXI_LEN_W;
  localparam DATA_W = `SCD_AXI_DATA_W;
  localparam LINE_W = `SCD_LINE_W;
  localparam SLOT_W = `SCD_ROB_SLOT_W;
  localparam SLOTS = `SCD_ROB_SLOTS;
  localparam COUNT_W = SLOT_W + 1;
  localparam BEAT_W = DATA_W + ID_W + 2 + 1;
  localparam HOLD_DEPTH = 2;
  localparam HOLD_COUNT_W = $clog2(HOLD_DEPTH + 1);

  // ==========================================================================
  // Slot allocation
  // ==========================================================================
  // Any free slot can be reserved, the lowest first, so a slow line holds
  // only its own slot. The slots of a burst are linked in visit order.
  reg     [       SLOTS-1:0] reserved_reg;
  reg     [       SLOTS-1:0] filled_reg;
  reg     [       SLOTS-1:0] poison_reg;
  reg     [ SLOTS*TAG_W-1:0] slot_tag_reg;
  reg     [SLOTS*SLOT_W-1:0] slot_next_reg;
  reg     [      SLOT_W-1:0] free_slot;
  integer                    free_search;

  always @(*) begin
    free_slot = {SLOT_W{1'b0}};
    for (free_search = SLOTS - 1; free_search >= 0; free_search = free_search - 1) begin
      if (!reserved_reg[free_search]) begin
        free_slot = free_search[SLOT_W-1:0];
      end
    end
  end

  assign rob_alloc_slot = free_slot;
  assign rob_space = !(&reserved_reg);

  wire rret_hit = rret_valid && (rret_port == PORT_ID);
  wire rob_write = rret_hit && reserved_reg[rret_slot] && !filled_reg[rret_slot];
  wire [TAG_W-1:0] fill_tag = slot_tag_reg[TAG_W*rret_slot+:TAG_W];

  // ==========================================================================
  // Burst table
  // ==========================================================================
  // Entries are taken in AR order at the tail and retire in any order once
  // their beats are sent. The head pointer passes retired entries one per
  // clock. Each entry remembers the previous burst of its ID still held and
  // may not start before that one has retired.
  reg [TAG_W:0] tail_ptr_reg;
  reg [TAG_W:0] head_ptr_reg;

  reg [BURSTS-1:0] live_reg;
  reg [BURSTS-1:0] error_reg;
  reg [BURSTS-1:0] fold_reg;
  reg [BURSTS-1:0] alloc_done_reg;
  reg [BURSTS-1:0] got_slot_reg;
  reg [BURSTS-1:0] tail_of_id_reg;
  reg [BURSTS-1:0] has_pred_reg;
  reg [BURSTS*TAG_W-1:0] pred_reg;
  reg [BURSTS*ID_W-1:0] id_reg;
  reg [BURSTS*WRAP_W-1:0] beat_reg;
  reg [BURSTS*WRAP_W-1:0] wrap_reg;
  reg [BURSTS*LEN_W-1:0] len_reg;
  reg [BURSTS*SLOT_W-1:0] first_slot_reg;
  reg [BURSTS*SLOT_W-1:0] last_slot_reg;
  reg [BURSTS*COUNT_W-1:0] unfilled_reg;

  wire [TAG_W-1:0] tail_index = tail_ptr_reg[TAG_W-1:0];
  wire [TAG_W-1:0] head_index = head_ptr_reg[TAG_W-1:0];
  wire table_full = (tail_index == head_index) && (tail_ptr_reg[TAG_W] != head_ptr_reg[TAG_W]);
  wire table_empty = (tail_ptr_reg == head_ptr_reg);
  wire push = s_burst_valid && s_burst_ready;
  wire head_free = !table_empty && !live_reg[head_index];

  assign s_burst_ready = !table_full;
  assign s_burst_tag   = tail_index;

  // ==========================================================================
  // Ready bursts and pick
  // ==========================================================================
  // A burst may start when it is the oldest held burst of its ID and either
  // is in error or has every line in the ROB. The oldest such burst is
  // picked. A line written in this clock is not counted here, so the pick
  // waits on registers only.
  wire [BURSTS-1:0] ready;
  wire [BURSTS-1:0] fill_hit;

  genvar entry;
  generate
    for (entry = 0; entry < BURSTS; entry = entry + 1) begin : g_ready
      wire [COUNT_W-1:0] unfilled = unfilled_reg[COUNT_W*entry+:COUNT_W];
      wire               lines_in;

      assign fill_hit[entry] = rob_write && (fill_tag == entry);
      assign lines_in = alloc_done_reg[entry] && (unfilled == {COUNT_W{1'b0}});
      assign ready[entry] = live_reg[entry] && !has_pred_reg[entry] &&
                            (error_reg[entry] || lines_in);
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */  // the upper copy only feeds the rotation
  wire    [2*BURSTS-1:0] ready_twice = {ready, ready} >> head_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [  BURSTS-1:0] ready_aged = ready_twice[BURSTS-1:0];
  reg     [   TAG_W-1:0] pick_offset;
  reg                    pick_valid;
  integer                age;

  always @(*) begin
    pick_valid  = 1'b0;
    pick_offset = {TAG_W{1'b0}};
    for (age = BURSTS - 1; age >= 0; age = age - 1) begin
      if (ready_aged[age]) begin
        pick_valid  = 1'b1;
        pick_offset = age[TAG_W-1:0];
      end
    end
  end

  wire [TAG_W-1:0] pick_tag = head_index + pick_offset;

  // ==========================================================================
  // Beat walk
  // ==========================================================================
  // The burst being sent is held in registers once its first beat is out.
  // Before that, the head is the picked burst, read straight from the table,
  // or with no burst picked, the burst of the line written in this clock.
  reg started_reg;
  reg [TAG_W-1:0] cur_tag_reg;
  reg [ID_W-1:0] cur_id_reg;
  reg cur_error_reg;
  reg [WRAP_W-1:0] cur_wrap_reg;
  reg [SLOT_W-1:0] cur_slot_reg;
  reg [WRAP_W-1:0] cur_beat_reg;
  reg [LEN_W-1:0] rem_reg;
  reg cur_fold_reg;
  reg [SLOT_W-1:0] fold_slot_reg;

  // Table reads for the picked and the filled burst
  wire [ID_W-1:0] pick_id = id_reg[ID_W*pick_tag+:ID_W];
  wire [WRAP_W-1:0] pick_wrap = wrap_reg[WRAP_W*pick_tag+:WRAP_W];
  wire [SLOT_W-1:0] pick_slot = first_slot_reg[SLOT_W*pick_tag+:SLOT_W];
  wire [WRAP_W-1:0] pick_beat = beat_reg[WRAP_W*pick_tag+:WRAP_W];
  wire [LEN_W-1:0] pick_len = len_reg[LEN_W*pick_tag+:LEN_W];
  wire [ID_W-1:0] fill_id = id_reg[ID_W*fill_tag+:ID_W];
  wire [WRAP_W-1:0] fill_wrap = wrap_reg[WRAP_W*fill_tag+:WRAP_W];
  wire [SLOT_W-1:0] fill_slot = first_slot_reg[SLOT_W*fill_tag+:SLOT_W];
  wire [WRAP_W-1:0] fill_beat = beat_reg[WRAP_W*fill_tag+:WRAP_W];
  wire [LEN_W-1:0] fill_len = len_reg[LEN_W*fill_tag+:LEN_W];
  wire [COUNT_W-1:0] fill_unfilled = unfilled_reg[COUNT_W*fill_tag+:COUNT_W];

  // Issue head, from registers only
  wire head_valid = started_reg || pick_valid;
  wire [ID_W-1:0] issue_id = started_reg ? cur_id_reg : pick_id;
  wire issue_error = started_reg ? cur_error_reg : error_reg[pick_tag];
  wire [SLOT_W-1:0] issue_slot = started_reg ? cur_slot_reg : pick_slot;
  wire [WRAP_W-1:0] issue_beat = started_reg ? cur_beat_reg : pick_beat;
  wire [LEN_W-1:0] issue_rem = started_reg ? rem_reg : pick_len;

  // Head of a take, which may be the bypassed burst. Its first slot is the
  // slot written in this clock.
  wire [TAG_W-1:0] head_tag = started_reg ? cur_tag_reg : pick_valid ? pick_tag : fill_tag;
  wire [ID_W-1:0] head_id = (started_reg || pick_valid) ? issue_id : fill_id;
  wire head_error = (started_reg || pick_valid) && issue_error;
  wire head_fold = started_reg ? cur_fold_reg : pick_valid ? fold_reg[pick_tag] : fold_reg[fill_tag];
  wire [WRAP_W-1:0] head_wrap = started_reg ? cur_wrap_reg : pick_valid ? pick_wrap : fill_wrap;
  wire [SLOT_W-1:0] owed_slot = (started_reg || pick_valid) ? issue_slot : rret_slot;
  wire [WRAP_W-1:0] cur_beat = (started_reg || pick_valid) ? issue_beat : fill_beat;
  wire [LEN_W-1:0] cur_rem = (started_reg || pick_valid) ? issue_rem : fill_len;
  wire [WRAP_W-1:0] beat_step = cur_beat + 1'b1;
  wire [WRAP_W-1:0] beat_next = (cur_beat & ~head_wrap) | (beat_step & head_wrap);
  wire beat_last = (cur_rem == {LEN_W{1'b0}});

  // ==========================================================================
  // Issue
  // ==========================================================================
  // A beat is issued into the stage register only when the R register and
  // the hold queue can absorb it and every older beat, whatever R does
  // meanwhile.
  reg stage_valid_reg;
  reg r_valid_reg;
  wire [HOLD_COUNT_W-1:0] hold_count;
  wire hold_valid;

  wire [HOLD_COUNT_W:0] r_occupancy = {1'b0, hold_count} +
      {{HOLD_COUNT_W{1'b0}}, r_valid_reg} + {{HOLD_COUNT_W{1'b0}}, stage_valid_reg};
  wire room = (r_occupancy <= HOLD_DEPTH[HOLD_COUNT_W:0]);
  wire owed_filled = filled_reg[issue_slot];
  wire rob_issue = head_valid && room && (issue_error || owed_filled);

  // With no burst picked and nothing staged, the line that completes a
  // burst at its first slot goes into the R register from the data path
  // register, in parallel with its ROB write.
  wire fill_starts = live_reg[fill_tag] && !has_pred_reg[fill_tag] && !error_reg[fill_tag] &&
                     alloc_done_reg[fill_tag] &&
                     (fill_unfilled == {{(COUNT_W - 1) {1'b0}}, 1'b1}) && (fill_slot == rret_slot);
  wire bypass = !started_reg && !pick_valid && !hold_valid && !stage_valid_reg && rob_write &&
                fill_starts;

  wire take = rob_issue || bypass;
  wire two_beat_wrap = (head_wrap[WRAP_W-1:1] == {(WRAP_W - 1) {1'b0}});
  wire visit_end = !head_error && (beat_last || (cur_beat[0] && !two_beat_wrap));

  // A folded burst keeps the slot of its first line past the first beat and
  // comes back to it for the last beat, which is the lower half of that line.
  wire fold_first = !started_reg && head_fold;
  wire fold_return = head_fold && (cur_rem == {{(LEN_W - 1) {1'b0}}, 1'b1});
  wire release_slot = take && visit_end && !fold_first;
  wire retire = take && beat_last;

  reg [SLOT_W-1:0] slot_after;

  always @(*) begin
    if (fold_return) begin
      slot_after = fold_slot_reg;
    end else if (visit_end) begin
      slot_after = slot_next_reg[SLOT_W*owed_slot+:SLOT_W];
    end else begin
      slot_after = owed_slot;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg   <= 1'b0;
      cur_tag_reg   <= {TAG_W{1'b0}};
      cur_id_reg    <= {ID_W{1'b0}};
      cur_error_reg <= 1'b0;
      cur_wrap_reg  <= {WRAP_W{1'b0}};
      cur_slot_reg  <= {SLOT_W{1'b0}};
      cur_beat_reg  <= {WRAP_W{1'b0}};
      rem_reg       <= {LEN_W{1'b0}};
      cur_fold_reg  <= 1'b0;
      fold_slot_reg <= {SLOT_W{1'b0}};
    end else if (take) begin
      started_reg   <= !beat_last;
      cur_tag_reg   <= head_tag;
      cur_id_reg    <= head_id;
      cur_error_reg <= head_error;
      cur_wrap_reg  <= head_wrap;
      cur_slot_reg  <= slot_after;
      cur_beat_reg  <= beat_next;
      rem_reg       <= cur_rem - 1'b1;
      cur_fold_reg  <= head_fold;
      if (fold_first) begin
        fold_slot_reg <= owed_slot;
      end
    end
  end

  // ==========================================================================
  // Slot state
  // ==========================================================================
  wire [SLOT_W-1:0] alloc_prev = last_slot_reg[SLOT_W*rob_alloc_tag+:SLOT_W];
  wire alloc_linked = got_slot_reg[rob_alloc_tag] && !(push && (rob_alloc_tag == tail_index));

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg  <= {SLOTS{1'b0}};
      filled_reg    <= {SLOTS{1'b0}};
      poison_reg    <= {SLOTS{1'b0}};
      slot_tag_reg  <= {(SLOTS * TAG_W) {1'b0}};
      slot_next_reg <= {(SLOTS * SLOT_W) {1'b0}};
    end else begin
      if (rob_alloc) begin
        reserved_reg[rob_alloc_slot]              <= 1'b1;
        slot_tag_reg[TAG_W*rob_alloc_slot+:TAG_W] <= rob_alloc_tag;
        if (alloc_linked) begin
          slot_next_reg[SLOT_W*alloc_prev+:SLOT_W] <= rob_alloc_slot;
        end
      end
      if (rob_write) begin
        filled_reg[rret_slot] <= 1'b1;
        poison_reg[rret_slot] <= rret_poison;
      end
      // A bypassed single-beat visit releases the slot it is written to.
      if (release_slot) begin
        reserved_reg[owed_slot] <= 1'b0;
        filled_reg[owed_slot]   <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Burst state
  // ==========================================================================
  // At most one held burst is the tail of an ID. The retiring burst still
  // matches here and is only taken out of has_pred, so pred_reg does not
  // wait for the issue decision.
  reg     [BURSTS-1:0] id_match;
  reg     [BURSTS-1:0] retiring;
  integer              index;

  always @(*) begin
    for (index = 0; index < BURSTS; index = index + 1) begin
      id_match[index] = live_reg[index] && tail_of_id_reg[index] &&
                        (id_reg[ID_W*index+:ID_W] == s_burst_id);
      retiring[index] = retire && (head_tag == index[TAG_W-1:0]);
    end
  end

  reg     [TAG_W-1:0] match_tag;
  integer             search;

  always @(*) begin
    match_tag = {TAG_W{1'b0}};
    for (search = 0; search < BURSTS; search = search + 1) begin
      if (id_match[search]) begin
        match_tag = search[TAG_W-1:0];
      end
    end
  end

  integer slot_entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      tail_ptr_reg   <= {(TAG_W + 1) {1'b0}};
      head_ptr_reg   <= {(TAG_W + 1) {1'b0}};
      live_reg       <= {BURSTS{1'b0}};
      error_reg      <= {BURSTS{1'b0}};
      fold_reg       <= {BURSTS{1'b0}};
      alloc_done_reg <= {BURSTS{1'b0}};
      got_slot_reg   <= {BURSTS{1'b0}};
      tail_of_id_reg <= {BURSTS{1'b0}};
      has_pred_reg   <= {BURSTS{1'b0}};
      pred_reg       <= {(BURSTS * TAG_W) {1'b0}};
      id_reg         <= {(BURSTS * ID_W) {1'b0}};
      beat_reg       <= {(BURSTS * WRAP_W) {1'b0}};
      wrap_reg       <= {(BURSTS * WRAP_W) {1'b0}};
      len_reg        <= {(BURSTS * LEN_W) {1'b0}};
      first_slot_reg <= {(BURSTS * SLOT_W) {1'b0}};
      last_slot_reg  <= {(BURSTS * SLOT_W) {1'b0}};
      unfilled_reg   <= {(BURSTS * COUNT_W) {1'b0}};
    end else begin
      if (head_free) begin
        head_ptr_reg <= head_ptr_reg + 1'b1;
      end

      for (slot_entry = 0; slot_entry < BURSTS; slot_entry = slot_entry + 1) begin
        // lines reserved and lines written
        if (rob_alloc && (rob_alloc_tag == slot_entry[TAG_W-1:0]) && !fill_hit[slot_entry]) begin
          unfilled_reg[COUNT_W*slot_entry+:COUNT_W] <=
              unfilled_reg[COUNT_W*slot_entry+:COUNT_W] + 1'b1;
        end else if (fill_hit[slot_entry] && !(rob_alloc && (rob_alloc_tag == slot_entry[TAG_W-1:0]))) begin
          unfilled_reg[COUNT_W*slot_entry+:COUNT_W] <=
              unfilled_reg[COUNT_W*slot_entry+:COUNT_W] - 1'b1;
        end
        if (rob_alloc && (rob_alloc_tag == slot_entry[TAG_W-1:0])) begin
          if (!got_slot_reg[slot_entry]) begin
            first_slot_reg[SLOT_W*slot_entry+:SLOT_W] <= rob_alloc_slot;
          end
          last_slot_reg[SLOT_W*slot_entry+:SLOT_W] <= rob_alloc_slot;
          got_slot_reg[slot_entry] <= 1'b1;
          if (rob_alloc_last) begin
            alloc_done_reg[slot_entry] <= 1'b1;
          end
        end

        // the next burst of an ID waits for this one to retire
        if (retire && (head_tag == slot_entry[TAG_W-1:0])) begin
          live_reg[slot_entry]       <= 1'b0;
          tail_of_id_reg[slot_entry] <= 1'b0;
        end
        if (retire && has_pred_reg[slot_entry] &&
            (pred_reg[TAG_W*slot_entry+:TAG_W] == head_tag)) begin
          has_pred_reg[slot_entry] <= 1'b0;
        end
        if (push && id_match[slot_entry]) begin
          tail_of_id_reg[slot_entry] <= 1'b0;
        end
      end

      // A new burst may get its first line in the clock it arrives.
      if (push) begin
        live_reg[tail_index] <= 1'b1;
        error_reg[tail_index] <= s_burst_error;
        fold_reg[tail_index] <= s_burst_fold;
        tail_of_id_reg[tail_index] <= 1'b1;
        has_pred_reg[tail_index] <= |(id_match & ~retiring);
        pred_reg[TAG_W*tail_index+:TAG_W] <= match_tag;
        id_reg[ID_W*tail_index+:ID_W] <= s_burst_id;
        beat_reg[WRAP_W*tail_index+:WRAP_W] <= s_burst_beat;
        wrap_reg[WRAP_W*tail_index+:WRAP_W] <= s_burst_wrap;
        len_reg[LEN_W*tail_index+:LEN_W] <= s_burst_len;
        got_slot_reg[tail_index] <= rob_alloc && (rob_alloc_tag == tail_index);
        alloc_done_reg[tail_index]              <= s_burst_error ||
                                                   (rob_alloc && (rob_alloc_tag == tail_index) &&
                                                    rob_alloc_last);
        unfilled_reg[COUNT_W*tail_index+:COUNT_W] <=
            (rob_alloc && (rob_alloc_tag == tail_index)) ? {{(COUNT_W - 1) {1'b0}}, 1'b1} :
                                                           {COUNT_W{1'b0}};
        if (rob_alloc && (rob_alloc_tag == tail_index)) begin
          first_slot_reg[SLOT_W*tail_index+:SLOT_W] <= rob_alloc_slot;
          last_slot_reg[SLOT_W*tail_index+:SLOT_W]  <= rob_alloc_slot;
        end
        tail_ptr_reg <= tail_ptr_reg + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Reorder buffer
  // ==========================================================================
  wire [LINE_W-1:0] rob_rd_data;

  scd_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(LINE_W)
  ) u_rob (
      .clk    (clk),
      .wr_en  (rob_write),
      .wr_addr(rret_slot),
      .wr_data(rret_data),
      .rd_en  (rob_issue && !issue_error),
      .rd_addr(issue_slot),
      .rd_data(rob_rd_data)
  );

  // ==========================================================================
  // Stage register
  // ==========================================================================
  reg stage_upper_reg;
  reg stage_zero_reg;
  reg [ID_W-1:0] stage_id_reg;
  reg [1:0] stage_resp_reg;
  reg stage_last_reg;

  wire [1:0] issue_resp = (issue_error || poison_reg[issue_slot]) ? `SCD_RESP_SLVERR :
                                                                     `SCD_RESP_OKAY;
  wire issue_last = (issue_rem == {LEN_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
      stage_upper_reg <= 1'b0;
      stage_zero_reg  <= 1'b0;
      stage_id_reg    <= {ID_W{1'b0}};
      stage_resp_reg  <= `SCD_RESP_OKAY;
      stage_last_reg  <= 1'b0;
    end else begin
      stage_valid_reg <= rob_issue;
      if (rob_issue) begin
        stage_upper_reg <= issue_beat[0];
        stage_zero_reg  <= issue_error;
        stage_id_reg    <= issue_id;
        stage_resp_reg  <= issue_resp;
        stage_last_reg  <= issue_last;
      end
    end
  end

  wire [DATA_W-1:0] stage_data = stage_zero_reg ? {DATA_W{1'b0}} :
      stage_upper_reg ? rob_rd_data[LINE_W-1:DATA_W] : rob_rd_data[DATA_W-1:0];
  wire [BEAT_W-1:0] stage_beat = {stage_id_reg, stage_data, stage_resp_reg, stage_last_reg};

  wire [DATA_W-1:0] bypass_data = cur_beat[0] ? rret_data[LINE_W-1:DATA_W] : rret_data[DATA_W-1:0];
  wire [1:0] bypass_resp = rret_poison ? `SCD_RESP_SLVERR : `SCD_RESP_OKAY;
  wire [BEAT_W-1:0] bypass_beat = {head_id, bypass_data, bypass_resp, beat_last};

  // ==========================================================================
  // Hold queue and R register
  // ==========================================================================
  // R is driven by its own register. A new beat goes there when it is free
  // and nothing older waits, and to the hold queue otherwise.
  wire [BEAT_W-1:0] hold_beat;
  wire hold_push;
  /* verilator lint_off UNUSEDSIGNAL */  // the room rule keeps it high, checked by SVA
  wire hold_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [BEAT_W-1:0] r_beat_reg;

  wire new_valid = stage_valid_reg || bypass;
  wire [BEAT_W-1:0] new_beat = stage_valid_reg ? stage_beat : bypass_beat;
  wire r_free = !r_valid_reg || s_axi_rready;

  assign hold_push = new_valid && (hold_valid || !r_free);

  scd_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(HOLD_DEPTH)
  ) u_hold_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(hold_push),
      .s_ready(hold_ready),
      .s_data (new_beat),
      .m_valid(hold_valid),
      .m_ready(r_free),
      .m_data (hold_beat),
      .count  (hold_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else if (r_free) begin
      r_valid_reg <= hold_valid || new_valid;
    end
  end

  always @(posedge clk) begin
    if (r_free) begin
      r_beat_reg <= hold_valid ? hold_beat : new_beat;
    end
  end

  assign s_axi_rvalid = r_valid_reg;
  assign {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast} = r_beat_reg;

endmodule
