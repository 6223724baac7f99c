// ============================================================================
// axi_port_model.sv : AXI port reference model
// ============================================================================
package axi_port_model_pkg;

  localparam int ADDR_W = 40;
  localparam int DATA_W = 256;
  localparam int STRB_W = 32;
  localparam int LINE_W = 512;
  localparam int MASK_W = 64;
  localparam int LINE_ADDR_W = 34;
  localparam int BEAT_BYTES = 32;
  localparam int PAGE_BYTES = 4096;

  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ==========================================================================
  // Transactions
  // ==========================================================================
  typedef struct {
    logic [7:0]        id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic              lock;
    logic [3:0]        qos;
  } ax_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } wbeat_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [1:0]        resp;
    logic              last;
    bit                check_data;
  } rbeat_t;

  typedef struct {
    logic [LINE_ADDR_W-1:0] addr;
    logic [MASK_W-1:0]      mask;
    logic [LINE_W-1:0]      data;
  } line_t;

  // ==========================================================================
  // Legality
  // ==========================================================================
  function automatic bit burst_error(ax_t ax);
    longint unsigned start;
    longint unsigned last_byte;
    if (ax.size != 3'd5) return 1;
    if (ax.burst != BURST_INCR && ax.burst != BURST_WRAP) return 1;
    if (ax.burst == BURST_WRAP) begin
      if (!(ax.len == 1 || ax.len == 3 || ax.len == 7 || ax.len == 15)) return 1;
      if (ax.addr % BEAT_BYTES != 0) return 1;
      return 0;
    end
    start = ax.addr;
    last_byte = (start / BEAT_BYTES) * BEAT_BYTES + (longint'(ax.len) + 1) * BEAT_BYTES - 1;
    return (last_byte / PAGE_BYTES) != (start / PAGE_BYTES);
  endfunction

  // Byte address of beat i, the start address itself for beat 0.
  function automatic longint unsigned beat_address(ax_t ax, int i);
    longint unsigned start = ax.addr;
    longint unsigned aligned = (start / BEAT_BYTES) * BEAT_BYTES;
    longint unsigned total;
    longint unsigned boundary;
    if (i == 0) return start;
    if (ax.burst == BURST_INCR) return aligned + longint'(i) * BEAT_BYTES;
    total = (longint'(ax.len) + 1) * BEAT_BYTES;
    boundary = (start / total) * total;
    return boundary + ((start - boundary) + longint'(i) * BEAT_BYTES) % total;
  endfunction

  // ==========================================================================
  // Read data source
  // ==========================================================================
  function automatic logic [31:0] mix32(logic [63:0] x);
    logic [63:0] z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    z = z ^ (z >> 31);
    return z[31:0];
  endfunction

  function automatic logic [LINE_W-1:0] line_data(logic [LINE_ADDR_W-1:0] line, int salt);
    logic [LINE_W-1:0] d;
    for (int k = 0; k < LINE_W / 32; k++) begin
      d[32*k+:32] = mix32({line, 4'(k), 26'(salt)});
    end
    return d;
  endfunction

  function automatic bit line_poison(logic [LINE_ADDR_W-1:0] line, int salt, int rate_per_64);
    logic [31:0] h = mix32({line, 30'(salt ^ 32'h5A5A)});
    return h[5:0] < 6'(rate_per_64);
  endfunction

  // ==========================================================================
  // Expected read behaviour
  // ==========================================================================
  // Every line of a burst is requested once. A read line is requested in the
  // order of its first beat, and a write line once its last beat is in.
  function automatic logic [LINE_ADDR_W-1:0] beat_line(ax_t ax, int i);
    return LINE_ADDR_W'(beat_address(ax, i) / 64);
  endfunction

  function automatic int first_beat_of_line(ax_t ax, int i);
    for (int k = 0; k < i; k++) begin
      if (beat_line(ax, k) == beat_line(ax, i)) return k;
    end
    return i;
  endfunction

  function automatic int last_beat_of_line(ax_t ax, int i);
    int n = int'(ax.len) + 1;
    for (int k = n - 1; k > i; k--) begin
      if (beat_line(ax, k) == beat_line(ax, i)) return k;
    end
    return i;
  endfunction

  function automatic void expect_read(ax_t ax, int salt, int poison_rate, ref rbeat_t beats[$],
                                      ref logic [LINE_ADDR_W-1:0] lines[$]);
    int n = int'(ax.len) + 1;
    bit err = burst_error(ax);
    for (int i = 0; i < n; i++) begin
      rbeat_t b;
      b.last = (i == n - 1);
      if (err) begin
        b.data = '0;
        b.resp = RESP_SLVERR;
        b.check_data = 0;
      end else begin
        logic [LINE_ADDR_W-1:0] line = beat_line(ax, i);
        logic [LINE_W-1:0] ld = line_data(line, salt);
        int half = (beat_address(ax, i) / 32) % 2;
        if (first_beat_of_line(ax, i) == i) lines.push_back(line);
        b.data = ld[DATA_W*half+:DATA_W];
        b.resp = line_poison(line, salt, poison_rate) ? RESP_SLVERR : RESP_OKAY;
        b.check_data = 1;
      end
      beats.push_back(b);
    end
  endfunction

  // ==========================================================================
  // Expected write lines
  // ==========================================================================
  function automatic void expect_write(ax_t ax, wbeat_t wbeats[$], ref line_t lines[$]);
    int n = int'(ax.len) + 1;
    if (burst_error(ax)) return;
    for (int i = 0; i < n; i++) begin
      line_t l;
      if (last_beat_of_line(ax, i) != i) continue;
      l.addr = beat_line(ax, i);
      l.mask = '0;
      l.data = '0;
      for (int k = 0; k <= i; k++) begin
        longint unsigned ak = beat_address(ax, k);
        int half = (ak / 32) % 2;
        logic [STRB_W-1:0] lanes = '1;
        if (beat_line(ax, k) != l.addr) continue;
        // Bytes below the start address are outside the burst.
        if (k == 0) lanes = lanes << (ak % BEAT_BYTES);
        l.mask[STRB_W*half+:STRB_W] = wbeats[k].strb & lanes;
        l.data[DATA_W*half+:DATA_W] = wbeats[k].data;
      end
      lines.push_back(l);
    end
  endfunction

  // Masked compare of a line request against its expectation.
  function automatic bit line_match(line_t exp_line, logic [LINE_ADDR_W-1:0] addr,
                                    logic [MASK_W-1:0] mask, logic [LINE_W-1:0] data);
    if (addr != exp_line.addr || mask != exp_line.mask) return 0;
    for (int b = 0; b < MASK_W; b++) begin
      if (mask[b] && data[8*b+:8] !== exp_line.data[8*b+:8]) return 0;
    end
    return 1;
  endfunction

endpackage
