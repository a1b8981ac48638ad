// =============================================================================
// pmt_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

// An instance sets MACRO_MIN_BITS to 0 to place even a small array on
// register-file macros. The attribute on the array tells synthesis which
// arrays the layout places on macros.
module pmt_ram_1r1w #(
    parameter  int WIDTH          = 32,
    parameter  int DEPTH          = 64,
    parameter  int MACRO_MIN_BITS = 4096,
    localparam int ADDR_W         = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_address,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [ WIDTH-1:0] read_data
);

`ifndef PMT_USE_MACROS

  // Behavioural array; a read of the address being written returns the old word
  (* pmt_macro_min_bits = MACRO_MIN_BITS *) logic [WIDTH-1:0] storage[DEPTH];

  always_ff @(posedge clk) begin
    if (write_enable) begin
      storage[write_address] <= write_data;
    end
    if (read_enable) begin
      read_data <= storage[read_address];
    end
  end

`else

  // ---------------------------------------------------------------------------
  // Register-file macro choice
  // ---------------------------------------------------------------------------
  // The one-port fakeram7 macros cannot take a read and a write in one cycle,
  // so every 1R1W array is tiled onto fakeregfile macros. The tile type is
  // the one with the least total area (areas in 0.001 um2 from the Liberty).
  localparam int MACRO_TYPES = 3;
  localparam int MACRO_WIDTH[MACRO_TYPES] = '{64, 64, 46};
  localparam int MACRO_DEPTH[MACRO_TYPES] = '{128, 64, 32};
  localparam int MACRO_AREA[MACRO_TYPES] = '{275188, 229324, 82413};

  function automatic int pick_macro();
    int     best;
    int     columns;
    int     rows;
    longint best_area;
    longint area;
    best      = 0;
    best_area = 0;
    for (int macro = 0; macro < MACRO_TYPES; macro++) begin
      columns = (WIDTH + MACRO_WIDTH[macro] - 1) / MACRO_WIDTH[macro];
      rows    = (DEPTH + MACRO_DEPTH[macro] - 1) / MACRO_DEPTH[macro];
      area    = longint'(columns) * longint'(rows) * longint'(MACRO_AREA[macro]);
      if (macro == 0 || area < best_area) begin
        best      = macro;
        best_area = area;
      end
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= MACRO_MIN_BITS) begin : g_behavioural
    (* pmt_macro_min_bits = MACRO_MIN_BITS *) logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        storage[write_address] <= write_data;
      end
      if (read_enable) begin
        read_data <= storage[read_address];
      end
    end

  end else begin : g_macro

    localparam int MACRO = pick_macro();
    localparam int TILE_W = MACRO_WIDTH[MACRO];
    localparam int TILE_DEPTH = MACRO_DEPTH[MACRO];
    localparam int LOCAL_W = $clog2(TILE_DEPTH);
    localparam int COLUMNS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLUMNS * TILE_W;

    // -------------------------------------------------------------------------
    // Address split
    // -------------------------------------------------------------------------
    logic [ LOCAL_W-1:0] write_local;
    logic [ LOCAL_W-1:0] read_local;
    logic [   ROW_W-1:0] write_row;
    logic [   ROW_W-1:0] read_row;
    logic [   ROW_W-1:0] read_row_q;
    logic [PADDED_W-1:0] write_padded;
    logic [PADDED_W-1:0] row_data     [ROWS];

    if (ADDR_W > LOCAL_W) begin : g_split
      assign write_local = write_address[LOCAL_W-1:0];
      assign read_local  = read_address[LOCAL_W-1:0];
      assign write_row   = write_address[ADDR_W-1:LOCAL_W];
      assign read_row    = read_address[ADDR_W-1:LOCAL_W];
    end else if (ADDR_W == LOCAL_W) begin : g_one_row
      assign write_local = write_address;
      assign read_local  = read_address;
      assign write_row   = '0;
      assign read_row    = '0;
    end else begin : g_short
      assign write_local = LOCAL_W'(write_address);
      assign read_local  = LOCAL_W'(read_address);
      assign write_row   = '0;
      assign read_row    = '0;
    end

    always_comb begin
      write_padded            = '0;
      write_padded[WIDTH-1:0] = write_data;
    end

    // Output row select follows the read, so the output holds between reads
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row_q <= read_row;
      end
    end

    // -------------------------------------------------------------------------
    // Tiles
    // -------------------------------------------------------------------------
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_write;
      logic tile_read;

      assign tile_write = write_enable && (write_row == ROW_W'(unsigned'(row)));
      assign tile_read  = read_enable && (read_row == ROW_W'(unsigned'(row)));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [TILE_W-1:0] tile_write_data;
        logic [TILE_W-1:0] tile_read_data;

        assign tile_write_data = write_padded[column*TILE_W+:TILE_W];
        assign row_data[row][column*TILE_W+:TILE_W] = tile_read_data;

        case (MACRO)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (tile_read),
                .raddr_in (read_local),
                .rdata_out(tile_read_data),
                .wclk     (clk),
                .wen_in   (tile_write),
                .waddr_in (write_local),
                .wdata_in (tile_write_data),
                .wmask_in ({TILE_W{1'b1}})
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (tile_read),
                .raddr_in (read_local),
                .rdata_out(tile_read_data),
                .wclk     (clk),
                .wen_in   (tile_write),
                .waddr_in (write_local),
                .wdata_in (tile_write_data),
                .wmask_in ({TILE_W{1'b1}})
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (tile_read),
                .raddr_in (read_local),
                .rdata_out(tile_read_data),
                .wclk     (clk),
                .wen_in   (tile_write),
                .waddr_in (write_local),
                .wdata_in (tile_write_data),
                .wmask_in ({TILE_W{1'b1}})
            );
          end
        endcase
      end
    end

    // -------------------------------------------------------------------------
    // Output row select
    // -------------------------------------------------------------------------
    always_comb begin
      read_data = '0;
      for (int row = 0; row < ROWS; row++) begin
        if (read_row_q == ROW_W'(unsigned'(row))) begin
          read_data = read_data | row_data[row][WIDTH-1:0];
        end
      end
    end

  end
`endif

endmodule
