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
    output wire               act_late_found,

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
  scd_sched_queue_pick #(
      .ENTRIES(ENTRIES)
  ) u_pick (
      .late           (late),
      .urgent         (urgent),
      .queue_preferred(queue_preferred),
      .older          (ahead),
      .cas_req        (cas_req),
      .cas_level2     (urgent),
      .cas_level1     ({ENTRIES{1'b1}}),
      .cas_grant      (cas_grant),
      .cas_found      (cas_found),
      .cas_level      (cas_level),
      .cas_index      (cas_index),
      .act_req        (act_req),
      .act_late       (late),
      .act_grant      (act_grant),
      .act_found      (act_found),
      .act_late_found (act_late_found),
      .pre_req        (pre_req),
      .pre_grant      (pre_grant),
      .pre_found      (pre_found),
      .pre_level      (pre_level)
  );

endmodule
