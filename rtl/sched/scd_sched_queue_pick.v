// ============================================================================
// scd_sched_queue_pick.v : column, activate and precharge pickers of a queue
// ============================================================================
`include "scd_defs.vh"

module scd_sched_queue_pick #(
    parameter ENTRIES = 64
) (
    input wire [        ENTRIES-1:0] late,
    input wire [        ENTRIES-1:0] urgent,
    input wire                       queue_preferred,
    input wire [ENTRIES*ENTRIES-1:0] older,

    // column
    input  wire [   ENTRIES-1:0] cas_req,
    input  wire [   ENTRIES-1:0] cas_level2,
    input  wire [   ENTRIES-1:0] cas_level1,
    output wire [   ENTRIES-1:0] cas_grant,
    output wire                  cas_found,
    output wire [           1:0] cas_level,
    output wire [`SCD_IDX_W-1:0] cas_index,

    // activate
    input  wire [ENTRIES-1:0] act_req,
    input  wire [ENTRIES-1:0] act_late,
    output wire [ENTRIES-1:0] act_grant,
    output wire               act_found,
    output wire               act_late_found,

    // precharge
    input  wire [ENTRIES-1:0] pre_req,
    output wire [ENTRIES-1:0] pre_grant,
    output wire               pre_found,
    output wire [        1:0] pre_level
);

  /* verilator lint_off UNUSEDSIGNAL */  // fields come from the grant vectors
  wire [`SCD_IDX_W-1:0] act_index;
  wire [`SCD_IDX_W-1:0] pre_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // Across the queues only the late level of an activate counts
  wire [           1:0] act_level;

  scd_sched_pick #(
      .ENTRIES (ENTRIES),
      .YOUNGEST(0)
  ) u_cas_pick (
      .request(cas_req),
      .level3 (late),
      .level2 (cas_level2),
      .level1 (cas_level1),
      .older  (older),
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
      .level3 (act_late),
      .level2 (urgent),
      .level1 ({ENTRIES{queue_preferred}}),
      .older  (older),
      .grant  (act_grant),
      .found  (act_found),
      .level  (act_level),
      .index  (act_index)
  );

  assign act_late_found = (act_level == 2'd3);

  scd_sched_pick #(
      .ENTRIES (ENTRIES),
      .YOUNGEST(0)
  ) u_pre_pick (
      .request(pre_req),
      .level3 (late),
      .level2 (urgent),
      .level1 ({ENTRIES{queue_preferred}}),
      .older  (older),
      .grant  (pre_grant),
      .found  (pre_found),
      .level  (pre_level),
      .index  (pre_index)
  );

endmodule
