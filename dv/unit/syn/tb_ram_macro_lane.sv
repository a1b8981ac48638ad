// =============================================================================
// tb_ram_macro_lane.sv : random traffic on one RAM wrapper against a model
// =============================================================================

module tb_ram_macro_lane #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64,
    parameter bit ONE_PORT = 1'b0,
    parameter bit EXPECT_MACRO = 1'b1,
    parameter int MACRO_MIN_BITS = 4096,
    parameter int CYCLES = 20000,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  logic              write_enable;
  logic [ADDR_W-1:0] write_address;
  logic [ WIDTH-1:0] write_data;
  logic              read_enable;
  logic [ADDR_W-1:0] read_address;
  logic              enable;
  logic [ WIDTH-1:0] read_data;

  // Reference model
  logic [ WIDTH-1:0] model          [DEPTH];
  bit                known          [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                expected_known;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  if (ONE_PORT) begin : g_sp
    pmt_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk         (clk),
        .enable      (enable),
        .write_enable(write_enable),
        .address     (write_address),
        .write_data  (write_data),
        .read_data   (read_data)
    );
    if (EXPECT_MACRO) begin : g_report
      initial
        $display(
            "pmt_ram_sp %0dx%0d: macro %0d, %0d rows x %0d columns",
            DEPTH,
            WIDTH,
            u_ram.g_macro.MACRO,
            u_ram.g_macro.ROWS,
            u_ram.g_macro.COLUMNS
        );
    end else begin : g_report
      initial
        $display(
            "pmt_ram_sp %0dx%0d: flops (%0d bits)", DEPTH, WIDTH, $bits(u_ram.g_behavioural.storage)
        );
    end
  end else begin : g_1r1w
    pmt_ram_1r1w #(
        .WIDTH         (WIDTH),
        .DEPTH         (DEPTH),
        .MACRO_MIN_BITS(MACRO_MIN_BITS)
    ) u_ram (
        .clk          (clk),
        .write_enable (write_enable),
        .write_address(write_address),
        .write_data   (write_data),
        .read_enable  (read_enable),
        .read_address (read_address),
        .read_data    (read_data)
    );
    if (EXPECT_MACRO) begin : g_report
      initial
        $display(
            "pmt_ram_1r1w %0dx%0d: macro %0d, %0d rows x %0d columns",
            DEPTH,
            WIDTH,
            u_ram.g_macro.MACRO,
            u_ram.g_macro.ROWS,
            u_ram.g_macro.COLUMNS
        );
    end else begin : g_report
      initial
        $display(
            "pmt_ram_1r1w %0dx%0d: flops (%0d bits)",
            DEPTH,
            WIDTH,
            $bits(
                u_ram.g_behavioural.storage
            )
        );
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      word[bit_index] = 1'($urandom);
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_address();
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    done           = 1'b0;
    errors         = 0;
    checks         = 0;
    expected_known = 1'b0;
    expected       = '0;
    for (int address = 0; address < DEPTH; address++) known[address] = 1'b0;
    write_enable  = 1'b0;
    read_enable   = 1'b0;
    enable        = 1'b0;
    write_address = '0;
    read_address  = '0;
    write_data    = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Check the output of the last edge, including hold cycles
      if (expected_known) begin
        checks++;
        if (read_data !== expected) begin
          errors++;
          if (errors <= 5)
            $display(
                "TEST FAILED: %s %0dx%0d cycle %0d read %h expected %h",
                ONE_PORT ? "sp" : "1r1w",
                DEPTH,
                WIDTH,
                cycle,
                read_data,
                expected
            );
        end
      end

      // Next request; a quarter of the 1R1W reads hit the address being written
      write_enable  = 1'($urandom_range(1));
      write_address = random_address();
      write_data    = random_word();
      read_enable   = ($urandom_range(3) != 0);
      read_address  = ($urandom_range(3) == 0) ? write_address : random_address();
      enable        = ($urandom_range(3) != 0);

      // Reference update at the coming edge
      @(posedge clk);
      if (ONE_PORT) begin
        if (enable && !write_enable) begin
          expected       = model[write_address];
          expected_known = known[write_address];
        end else if (enable) begin
          model[write_address] = write_data;
          known[write_address] = 1'b1;
        end
      end else begin
        if (read_enable) begin
          expected       = model[read_address];
          expected_known = known[read_address];
        end
        if (write_enable) begin
          model[write_address] = write_data;
          known[write_address] = 1'b1;
        end
      end
    end
    done = 1'b1;
  end

endmodule
