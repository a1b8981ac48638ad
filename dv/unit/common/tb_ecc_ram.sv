// =============================================================================
// tb_ecc_ram.sv : ECC RAM reads, injected errors and scrub write-back
// =============================================================================

module tb_ecc_ram;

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
  logic              read_uncorrectable;
  logic              scrub_tick;
  logic              scrub_corrected;
  logic              scrub_uncorrectable;
  logic [DATA_W-1:0] golden              [DEPTH];
  int                errors = 0;
  int                scrub_fixes = 0;
  int                scrub_doubles = 0;

  always #5 clk = ~clk;

  pmt_ecc_ram #(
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
      .read_uncorrectable (read_uncorrectable),
      .scrub_tick         (scrub_tick),
      .scrub_corrected    (scrub_corrected),
      .scrub_uncorrectable(scrub_uncorrectable)
  );

  always @(posedge clk) begin
    if (scrub_corrected) scrub_fixes++;
    if (scrub_uncorrectable) scrub_doubles++;
  end

  task automatic write_word(input int address, input logic [DATA_W-1:0] value);
    @(negedge clk);
    write_enable  = 1'b1;
    write_address = 4'(address);
    write_data    = value;
    golden[address] = value;
    @(negedge clk);
    write_enable = 1'b0;
  endtask

  task automatic read_word(input int address, input logic expect_corrected,
                           input logic expect_uncorrectable);
    @(negedge clk);
    read_enable  = 1'b1;
    read_address = 4'(address);
    @(negedge clk);
    read_enable = 1'b0;
    if (read_corrected !== expect_corrected || read_uncorrectable !== expect_uncorrectable ||
        (!expect_uncorrectable && read_data !== golden[address])) begin
      $display("read %0d: data %h expected %h flags %b%b", address, read_data, golden[address],
               read_corrected, read_uncorrectable);
      errors++;
    end
  endtask

  initial begin
    reset = 1'b1;
    write_enable = 1'b0;
    read_enable = 1'b0;
    scrub_tick = 1'b0;
    repeat (3) @(posedge clk);
    reset = 1'b0;

    // Clean words
    for (int a = 0; a < DEPTH; a++) write_word(a, $urandom());
    for (int a = 0; a < DEPTH; a++) read_word(a, 1'b0, 1'b0);

    // Single and double errors seen by reads
    dut.u_ram.storage[3] = dut.u_ram.storage[3] ^ CODE_W'(1 << 5);
    read_word(3, 1'b1, 1'b0);
    dut.u_ram.storage[7] = dut.u_ram.storage[7] ^ CODE_W'(3 << 10);
    read_word(7, 1'b0, 1'b1);
    write_word(7, $urandom());

    // Scrub sweep repairs the single error at word 3
    for (int step = 0; step < 2 * DEPTH; step++) begin
      @(negedge clk);
      scrub_tick = 1'b1;
      @(negedge clk);
      scrub_tick = 1'b0;
      repeat (4) @(negedge clk);
    end
    if (scrub_fixes < 1 || scrub_doubles != 0) begin
      $display("scrub counts fixes %0d doubles %0d", scrub_fixes, scrub_doubles);
      errors++;
    end
    read_word(3, 1'b0, 1'b0);

    // A user write to the word under scrub wins
    dut.u_ram.storage[0] = dut.u_ram.storage[0] ^ CODE_W'(1);
    fork
      begin
        @(negedge clk);
        scrub_tick = 1'b1;
        @(negedge clk);
        scrub_tick = 1'b0;
      end
    join
    write_word(0, 32'h1234_5678);
    repeat (4) @(negedge clk);
    read_word(0, 1'b0, 1'b0);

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
