// ============================================================================
// scd_sched_rdq_pick.v : read queue pickers with the port preference
// ============================================================================
`include "scd_defs.vh"

module scd_sched_rdq_pick #(
    parameter ENTRIES = 64
) (
    input wire [        ENTRIES-1:0] late,
    input wire [        ENTRIES-1:0] urgent,
    input wire [        ENTRIES-1:0] prefer,
    input wire                       queue_preferred,
    input wire [ENTRIES*ENTRIES-1:0] older,

    // column
    input  wire [   ENTRIES-1:0] cas_req,
    output wire [   ENTRIES-1:0] cas_grant,
    output wire                  cas_found,
    output wire [           1:0] cas_level,
    output wire [`SCD_IDX_W-1:0] cas_index,

    // activate
    input  wire [ENTRIES-1:0] act_req,
    output wire [ENTRIES-1:0] act_grant,
    output wire               act_found,

    // precharge
    input  wire [ENTRIES-1:0] pre_req,
    output wire [ENTRIES-1:0] pre_grant,
    output wire               pre_found,
    output wire [        1:0] pre_level
);

  // ==========================================================================
  // Pick order
  // ==========================================================================
  // Row i of ahead holds the entries that win over entry i at its level.
  // A late entry keeps plain age order, so the preference never delays a
  // line past its age bound. Any other entry of the preferred port is beaten
  // only by older entries of that port, and an entry of another port by
  // every older entry and every entry of the preferred port. The matrix
  // depends on registers only and stays off the request path of the picks.
  wire [ENTRIES*ENTRIES-1:0] ahead;

  genvar gi;
  generate
    for (gi = 0; gi < ENTRIES; gi = gi + 1) begin : g_row
      wire [ENTRIES-1:0] row_older = older[gi*ENTRIES+:ENTRIES];
      wire [ENTRIES-1:0] row_port = prefer[gi] ? (row_older & prefer) : (row_older | prefer);
      assign ahead[gi*ENTRIES+:ENTRIES] = late[gi] ? row_older : row_port;
    end
  endgenerate

  // ==========================================================================
  // Pickers
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */  // fields come from the grant vectors
  wire [`SCD_IDX_W-1:0] act_index;
  wire [`SCD_IDX_W-1:0] pre_index;
  wire [           1:0] act_level;
  /* verilator lint_on UNUSEDSIGNAL */

  scd_sched_pick #(
      .ENTRIES (ENTRIES),
      .YOUNGEST(0)
  ) u_cas_pick (
      .request(cas_req),
      .level3 (late),
      .level2 (urgent),
      .level1 ({ENTRIES{1'b1}}),
      .older  (ahead),
      .grant  (cas_grant),
      .found  (cas_found),
      .level  (cas_level),
      .index  (cas_index)
  );

  scd_sched_pick #(
      .ENTRIES (ENTRIES),
      .YOUNGEST(0)
  ) u_act_pick (
      .request(act_req),
      .level3 (late),
      .level2 (urgent),
      .level1 ({ENTRIES{queue_preferred}}),
      .older  (ahead),
      .grant  (act_grant),
      .found  (act_found),
      .level  (act_level),
      .index  (act_index)
  );

  scd_sched_pick #(
      .ENTRIES (ENTRIES),
      .YOUNGEST(0)
  ) u_pre_pick (
      .request(pre_req),
      .level3 (late),
      .level2 (urgent),
      .level1 ({ENTRIES{queue_preferred}}),
      .older  (ahead),
      .grant  (pre_grant),
      .found  (pre_found),
      .level  (pre_level),
      .index  (pre_index)
  );

endmodule
