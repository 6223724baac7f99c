// ============================================================================
// scd_tb_ddr4_train.svh : training modes of the DDR4 rank model
// ============================================================================
// Included in the body of scd_tb_ddr4. Write leveling is MR1 A7, VREFDQ
// training MR6 A7 with the value in A5:A0, and the MPR page and readout
// format MR3 A1:A0 and A12:A11 (JESD79-4, MR1, MR3 and MR6).

    localparam int MR1_WLVL    = 7;
    localparam int MR6_VREF_EN = 7;

    longint    wlvl_entry_t[2];
    longint    vref_entry_t[2];
    longint    vref_exit_t[2];
    longint    mpr_rd_t[2];
    longint    n_mpr_rd[2];
    bit        wlvl_q[2];
    rd_eye_t   rd_eye[longint];

    function void train_reset();
      for (int r = 0; r < 2; r++) begin
        wlvl_entry_t[r] = NEVER;
        vref_entry_t[r] = NEVER;
        vref_exit_t[r]  = NEVER;
        mpr_rd_t[r]     = NEVER;
        wlvl_q[r]       = 0;
      end
      rd_eye.delete();
    endfunction

    function bit wlvl_mode(int rank);
      for (int d = 0; d < 9; d++) if (mr[rank][d][1][MR1_WLVL]) return 1;
      return 0;
    endfunction

    function bit vref_mode(int rank);
      for (int d = 0; d < 9; d++) if (mr[rank][d][6][MR6_VREF_EN]) return 1;
      return 0;
    endfunction

    function string mode_name(int rank);
      if (mpr_mode(rank)) return "MPR";
      if (wlvl_mode(rank)) return "write leveling";
      if (vref_mode(rank)) return "VREFDQ training";
      return "";
    endfunction

    // ------------------------------------------------------------------------
    // Command rules of the training modes
    // ------------------------------------------------------------------------
    function void train_checks(int r, dev_cmd_e c);
      if (c == DEV_PDE || c == DEV_SRE || c == DEV_REF || c == DEV_ZQCS || c == DEV_ZQCL)
        if (mode_name(r) != "")
          fail(r, $sformatf("%s while the rank is in %s mode", c.name(), mode_name(r)));
      if (wlvl_mode(r) && c != DEV_MRS)
        fail(r, $sformatf("%s while the rank is in write leveling mode", c.name()));
      if (c != DEV_MRS && c != DEV_PDE) begin
        if (vref_mode(r)) need(r, vref_entry_t[r] + TVREFDQE_CK, $sformatf("tVREFDQE before %s", c.name()));
        need(r, vref_exit_t[r] + TVREFDQX_CK, $sformatf("tVREFDQX before %s", c.name()));
      end
    endfunction

    // Mode register writes that change a training mode. A PDA write is
    // timed from its MRS like any other.
    function void train_mrs(int r, int index, bit [17:0] op);
      if (index == 1) begin
        if (op[MR1_WLVL] && !wlvl_q[r]) wlvl_entry_t[r] = now;
        wlvl_q[r] = op[MR1_WLVL];
      end
      if (index == 6) begin
        if (op[MR6_VREF_EN]) vref_entry_t[r] = now;
        else if (vref_mode(r)) vref_exit_t[r] = now;
      end
    endfunction

    // An MPR read: page 0, serial format, location 0 as the training units
    // use it. Other pages and formats are not modelled.
    function void mpr_read(int r, bit [1:0] bg, bit [1:0] ba, bit [17:0] a);
      bit [17:0] mr3;
      mr3 = mr[r][0][3];
      if (mr3[1:0] != 2'b00 || mr3[12:11] != 2'b00)
        fail(r, $sformatf("MPR read of page %0d in format %0d, only page 0 serial is modelled", mr3[1:0], mr3[12:11]));
      if (bg != 0 || ba != 0 || a[9:0] != 0)
        fail(r, $sformatf("RD in MPR mode to BG %0d BA %0d column 0x%0h, not the training location", bg, ba, a[9:0]));
      mpr_rd_t[r] = now;
      n_mpr_rd[r]++;
    endfunction

    // The read eye is applied by the PHY model when it returns the burst.
    // The rank records the mode of each burst for it: MPR reads are training
    // samples, and reads in VREFDQ training carry the write sample of each
    // lane and are not data samples.
    function void train_read(int r, longint start);
      rd_eye_t e;
      e.rank = r;
      e.mpr  = mpr_mode(r);
      e.vref = vref_mode(r);
      rd_eye[2 * start] = e;
    endfunction

    // Lanes whose devices take the write burst inverted, from the write eye
    // at each device's own VREFDQ value.
    function bit [8:0] train_write_fail(int r);
      int vref[9];
      for (int d = 0; d < 9; d++) vref[d] = mr[r][d][6][5:0];
      return scd_tb_eye::get().write_fail(r, vref, vref_mode(r));
    endfunction
