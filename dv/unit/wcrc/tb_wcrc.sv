// ============================================================================
// tb_wcrc.sv : scd_wcrc unit testbench
// ============================================================================
`timescale 1ns / 1ps

module tb_wcrc;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic        mask_on;
  logic [63:0] data;
  logic [ 7:0] mask_n;
  logic [ 7:0] crc;

  scd_wcrc dut (
      .mask_on(mask_on),
      .data   (data),
      .mask_n (mask_n),
      .crc    (crc)
  );

  // ==========================================================================
  // Serial reference
  // ==========================================================================
  // One bit per shift, most significant code word bit first, feedback
  // x^2 + x + 1 into the low bits.
  function automatic logic [7:0] serial_crc(input logic [71:0] word);
    logic [7:0] state = 8'h00;
    logic feedback;
    for (int bit_index = 71; bit_index >= 0; bit_index--) begin
      feedback = state[7] ^ word[bit_index];
      state = {state[6:0], 1'b0};
      if (feedback) state = state ^ 8'h07;
    end
    return state;
  endfunction

  // Code word from the x8 bit map: DQk of transfer b is bit 8k+b, DM_n or
  // DBI_n of transfer b is bit 64+b and reads as 1 while both are off.
  function automatic logic [71:0] code_word(input logic [63:0] beats, input logic [7:0] pins_n,
                                            input logic pins_on);
    logic [71:0] word;
    for (int transfer = 0; transfer < 8; transfer++) begin
      for (int dq = 0; dq < 8; dq++) word[8*dq+transfer] = beats[8*transfer+dq];
      word[64+transfer] = pins_on ? pins_n[transfer] : 1'b1;
    end
    return word;
  endfunction

  // ==========================================================================
  // Printed equations
  // ==========================================================================
  // Bits 0 to 5 of the CRC8_D72 equations as printed in the data sheets
  // that reproduce the standard, as lists of code word bits.
  int printed[6][$] = '{
      '{69, 68, 67, 66, 64, 63, 60, 56, 54, 53, 52, 50, 49, 48, 45, 43, 40, 39, 35, 34, 31, 30,
        28, 23, 21, 19, 18, 16, 14, 12, 8, 7, 6, 0},
      '{70, 66, 65, 63, 61, 60, 57, 56, 55, 52, 51, 48, 46, 45, 44, 43, 41, 39, 36, 34, 32, 30,
        29, 28, 24, 23, 22, 21, 20, 18, 17, 16, 15, 14, 13, 12, 9, 6, 1, 0},
      '{71, 69, 68, 63, 62, 61, 60, 58, 57, 54, 50, 48, 47, 46, 44, 43, 42, 39, 37, 34, 33, 29,
        28, 25, 24, 22, 17, 15, 13, 12, 10, 8, 6, 2, 1, 0},
      '{70, 69, 64, 63, 62, 61, 59, 58, 55, 51, 49, 48, 47, 45, 44, 43, 40, 38, 35, 34, 30, 29,
        26, 25, 23, 18, 16, 14, 13, 11, 9, 7, 3, 2, 1},
      '{71, 70, 65, 64, 63, 62, 60, 59, 56, 52, 50, 49, 48, 46, 45, 44, 41, 39, 36, 35, 31, 30,
        27, 26, 24, 19, 17, 15, 14, 12, 10, 8, 4, 3, 2},
      '{71, 66, 65, 64, 63, 61, 60, 57, 53, 51, 50, 49, 47, 46, 45, 42, 40, 37, 36, 32, 31, 28,
        27, 25, 20, 18, 16, 15, 13, 11, 9, 5, 4, 3}
  };

  function automatic logic [5:0] printed_crc(input logic [71:0] word);
    logic [5:0] value = '0;
    for (int crc_bit = 0; crc_bit < 6; crc_bit++) begin
      foreach (printed[crc_bit][k]) value[crc_bit] ^= word[printed[crc_bit][k]];
    end
    return value;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  int errors = 0;
  int checks = 0;

  task automatic apply(input logic [63:0] beats, input logic [7:0] pins_n, input logic pins_on,
                       input string name);
    logic [71:0] word;
    logic [ 7:0] expected;
    data    = beats;
    mask_n  = pins_n;
    mask_on = pins_on;
    #1;
    word     = code_word(beats, pins_n, pins_on);
    expected = serial_crc(word);
    checks++;
    if (crc !== expected) begin
      errors++;
      if (errors <= 10)
        $display("ERROR %s: data %h mask_n %h on %0d crc %h, serial reference %h", name, beats,
                 pins_n, pins_on, crc, expected);
      if ($test$plusargs("first_error_fatal")) $fatal(1, "stopped at the first error");
    end
    if (crc[5:0] !== printed_crc(word)) begin
      errors++;
      if (errors <= 10)
        $display("ERROR %s: data %h crc[5:0] %h, printed equations %h", name, beats, crc[5:0],
                 printed_crc(word));
      if ($test$plusargs("first_error_fatal")) $fatal(1, "stopped at the first error");
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int unsigned seed = 1;

  initial begin
    logic [63:0] beats;
    logic [ 7:0] pins_n;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    // The code word of all zeros has a zero checksum
    apply(64'd0, 8'h00, 1'b1, "all zeros");

    // Single bits of the code word, so each tap is seen alone
    for (int position = 0; position < 64; position++) begin
      apply(64'd1 << position, 8'hff, 1'b0, "single data bit");
      apply(64'd1 << position, 8'hff, 1'b1, "single data bit, pins on");
    end
    for (int transfer = 0; transfer < 8; transfer++) begin
      apply(64'd0, ~(8'd1 << transfer), 1'b1, "single pin low");
    end

    // Pins off: the pin inputs must not matter
    for (int n = 0; n < 2000; n++) begin
      beats  = {$urandom, $urandom};
      pins_n = 8'($urandom);
      apply(beats, pins_n, 1'b0, "random, pins off");
      apply(beats, 8'hff, 1'b1, "random, pins high");
    end

    // DBI or DM on: random pins
    for (int n = 0; n < 4000; n++) begin
      beats  = {$urandom, $urandom};
      pins_n = 8'($urandom);
      apply(beats, pins_n, 1'b1, "random, pins on");
    end

    if (errors != 0) begin
      $display("TEST tb_wcrc FAIL: %0d errors in %0d checks", errors, checks);
    end else begin
      $display("TEST tb_wcrc PASS");
    end
    $finish;
  end

endmodule
