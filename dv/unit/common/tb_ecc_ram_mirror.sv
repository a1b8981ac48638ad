// =============================================================================
// tb_ecc_ram_mirror.sv : two-copy ECC RAM repair by reads and by scrub
// =============================================================================

module tb_ecc_ram_mirror;

  localparam int DATA_W = 32;
  localparam int DEPTH = 16;
  localparam int CODE_W = pmt_secded_pkg::code_width(DATA_W);

  logic              clk = 1'b0;
  logic              reset;
  logic              write_enable;
  logic [       3:0] write_address;
  logic [DATA_W-1:0] write_data;
  logic              read_enable;
  logic [       3:0] read_address;
  logic [DATA_W-1:0] read_data;
  logic              read_corrected;
  logic              read_repaired;
  logic              read_uncorrectable;
  logic              scrub_tick;
  logic              scrub_corrected;
  logic              scrub_repaired;
  logic              scrub_uncorrectable;
  logic [       3:0] check_address;
  logic [DATA_W-1:0] golden              [DEPTH];
  int                errors = 0;
  int                scrub_fixes = 0;
  int                scrub_repairs = 0;
  int                scrub_doubles = 0;
  int                repair_address = -1;

  always #5 clk = ~clk;

  pmt_ecc_ram_mirror #(
      .DATA_W(DATA_W),
      .DEPTH (DEPTH)
  ) dut (
      .clk                (clk),
      .reset              (reset),
      .write_enable       (write_enable),
      .write_address      (write_address),
      .write_data         (write_data),
      .read_enable        (read_enable),
      .read_address       (read_address),
      .read_data          (read_data),
      .read_corrected     (read_corrected),
      .read_repaired      (read_repaired),
      .read_uncorrectable (read_uncorrectable),
      .scrub_tick         (scrub_tick),
      .scrub_corrected    (scrub_corrected),
      .scrub_repaired     (scrub_repaired),
      .scrub_uncorrectable(scrub_uncorrectable),
      .check_address      (check_address)
  );

  // Reports are counted outside reset only, because the first edge still
  // sees the random initial state
  always @(posedge clk) begin
    if (!reset) begin
      if (scrub_corrected) scrub_fixes++;
      if (scrub_repaired) begin
        scrub_repairs++;
        repair_address = int'(check_address);
      end
      if (scrub_uncorrectable) scrub_doubles++;
    end
  end

  task automatic fail(input string message);
    $display("ERROR: %s", message);
    errors++;
  endtask

  task automatic flip(input int copy, input int address, input int bits);
    logic [CODE_W-1:0] mask;
    mask = (bits > 1) ? CODE_W'(3 << (4 + 3 * copy)) : CODE_W'(1 << (2 + copy));
    if (copy == 0) dut.g_copy[0].u_copy.u_ram.storage[address] ^= mask;
    else dut.g_copy[1].u_copy.u_ram.storage[address] ^= mask;
  endtask

  function automatic bit copies_clean(input int address);
    return dut.g_copy[0].u_copy.u_ram.storage[address] == dut.g_copy[1].u_copy.u_ram.storage[address];
  endfunction

  task automatic write_word(input int address, input logic [DATA_W-1:0] value);
    @(negedge clk);
    write_enable  = 1'b1;
    write_address = 4'(address);
    write_data    = value;
    golden[address] = value;
    @(negedge clk);
    write_enable = 1'b0;
  endtask

  task automatic read_word(input int address, input logic [2:0] expect_flags, input string what);
    @(negedge clk);
    read_enable  = 1'b1;
    read_address = 4'(address);
    @(negedge clk);
    read_enable = 1'b0;
    if ({read_corrected, read_repaired, read_uncorrectable} !== expect_flags
        || (!expect_flags[0] && read_data !== golden[address])) begin
      fail($sformatf(
           "%s: word %0d data %h expected %h flags %b%b%b",
           what,
           address,
           read_data,
           golden[address],
           read_corrected,
           read_repaired,
           read_uncorrectable
           ));
    end
  endtask

  task automatic scrub_sweep();
    for (int step = 0; step < DEPTH; step++) begin
      @(negedge clk);
      scrub_tick = 1'b1;
      @(negedge clk);
      scrub_tick = 1'b0;
      repeat (4) @(negedge clk);
    end
  endtask

  initial begin
    reset = 1'b1;
    write_enable = 1'b0;
    read_enable = 1'b0;
    scrub_tick = 1'b0;
    repeat (3) @(posedge clk);
    reset = 1'b0;

    for (int a = 0; a < DEPTH; a++) write_word(a, $urandom());
    for (int a = 0; a < DEPTH; a++) read_word(a, 3'b000, "clean");

    // Reads: single-bit error in either copy, double-bit error in one copy
    flip(1, 2, 1);
    read_word(2, 3'b100, "single-bit error in the second copy");
    repeat (2) @(negedge clk);
    if (!copies_clean(2)) fail("word 2 not written back");
    flip(0, 5, 2);
    read_word(5, 3'b110, "double-bit error in the first copy");
    repeat (2) @(negedge clk);
    if (!copies_clean(5)) fail("word 5 not rewritten from the good copy");
    read_word(5, 3'b000, "word 5 after its repair");
    flip(1, 6, 2);
    read_word(6, 3'b110, "double-bit error in the second copy");
    repeat (2) @(negedge clk);
    if (!copies_clean(6)) fail("word 6 not rewritten from the good copy");
    read_word(6, 3'b000, "word 6 after its repair");

    // Both copies bad: reported and left alone
    flip(0, 9, 2);
    flip(1, 9, 2);
    read_word(9, 3'b001, "double-bit error in both copies");
    read_word(9, 3'b001, "word 9 read again");
    write_word(9, $urandom());
    read_word(9, 3'b000, "word 9 rewritten");

    // Scrub: repair from the second copy, then a sweep finds nothing
    flip(0, 11, 2);
    scrub_sweep();
    if (scrub_repairs != 1 || repair_address != 11 || scrub_fixes != 1 || scrub_doubles != 0) begin
      fail($sformatf(
           "scrub counts repairs %0d at %0d, fixes %0d, doubles %0d",
           scrub_repairs,
           repair_address,
           scrub_fixes,
           scrub_doubles
           ));
    end
    if (!copies_clean(11)) fail("word 11 not repaired by the scrub");
    read_word(11, 3'b000, "word 11 after the scrub");
    scrub_sweep();
    if (scrub_repairs != 1 || scrub_fixes != 1) fail("second sweep found errors");

    // A user write in the cycle of the check wins over the write-back
    flip(0, 13, 2);
    @(negedge clk);
    read_enable  = 1'b1;
    read_address = 4'd13;
    @(negedge clk);
    read_enable   = 1'b0;
    write_enable  = 1'b1;
    write_address = 4'd13;
    write_data    = 32'hA5A5_0F0F;
    golden[13]    = 32'hA5A5_0F0F;
    @(negedge clk);
    write_enable = 1'b0;
    repeat (3) @(negedge clk);
    read_word(13, 3'b000, "word 13 after the user write");

    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #100000;
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule
