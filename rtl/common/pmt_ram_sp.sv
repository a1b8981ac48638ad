// =============================================================================
// pmt_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module pmt_ram_sp #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] address,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

`ifndef PMT_USE_MACROS

  logic [WIDTH-1:0] storage[DEPTH];

  // A write returns no read data
  always_ff @(posedge clk) begin
    if (enable) begin
      if (write_enable) begin
        storage[address] <= write_data;
      end else begin
        read_data <= storage[address];
      end
    end
  end

`else

  // Arrays up to this size stay in flops, as the layout flow requires
  localparam int MACRO_MIN_BITS = 4096;

  // ---------------------------------------------------------------------------
  // One-port macro choice
  // ---------------------------------------------------------------------------
  // The tile type is the fakeram7 macro with the least total area (areas in
  // 0.001 um2 from the Liberty). The macros have no write mask, so every
  // tile of a row is written whole.
  localparam int MACRO_TYPES = 9;
  localparam int MACRO_WIDTH[MACRO_TYPES] = '{64, 39, 256, 32, 34, 21, 25, 256, 28};
  localparam int MACRO_DEPTH[MACRO_TYPES] = '{128, 2048, 256, 256, 256, 64, 64, 64, 64};
  localparam int MACRO_AREA[MACRO_TYPES] = '{
      343985,
      3353857,
      2751883,
      343985,
      365484,
      56435,
      67185,
      1517411,
      75247
  };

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
    logic [WIDTH-1:0] storage[DEPTH];

    // A write returns no read data
    always_ff @(posedge clk) begin
      if (enable) begin
        if (write_enable) begin
          storage[address] <= write_data;
        end else begin
          read_data <= storage[address];
        end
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
    logic [ LOCAL_W-1:0] local_address;
    logic [   ROW_W-1:0] row;
    logic [   ROW_W-1:0] read_row_q;
    logic [PADDED_W-1:0] write_padded;
    logic [PADDED_W-1:0] row_data      [ROWS];

    if (ADDR_W > LOCAL_W) begin : g_split
      assign local_address = address[LOCAL_W-1:0];
      assign row           = address[ADDR_W-1:LOCAL_W];
    end else if (ADDR_W == LOCAL_W) begin : g_one_row
      assign local_address = address;
      assign row           = '0;
    end else begin : g_short
      assign local_address = LOCAL_W'(address);
      assign row           = '0;
    end

    always_comb begin
      write_padded            = '0;
      write_padded[WIDTH-1:0] = write_data;
    end

    // Output row select follows the read, so the output holds over writes
    always_ff @(posedge clk) begin
      if (enable && !write_enable) begin
        read_row_q <= row;
      end
    end

    // -------------------------------------------------------------------------
    // Tiles
    // -------------------------------------------------------------------------
    for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : g_row
      logic tile_enable;

      assign tile_enable = enable && (row == ROW_W'(unsigned'(tile_row)));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [TILE_W-1:0] tile_write_data;
        logic [TILE_W-1:0] tile_read_data;

        assign tile_write_data = write_padded[column*TILE_W+:TILE_W];
        assign row_data[tile_row][column*TILE_W+:TILE_W] = tile_read_data;

        case (MACRO)
          0: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (write_enable),
                .addr_in(local_address),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          1: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (write_enable),
                .addr_in(local_address),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          2: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (write_enable),
                .addr_in(local_address),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (write_enable),
                .addr_in(local_address),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          4: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (write_enable),
                .addr_in(local_address),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          5: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (write_enable),
                .addr_in(local_address),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          6: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (write_enable),
                .addr_in(local_address),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          7: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (write_enable),
                .addr_in(local_address),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
            );
          end
          default:
          begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (tile_enable),
                .we_in  (write_enable),
                .addr_in(local_address),
                .wd_in  (tile_write_data),
                .rd_out (tile_read_data)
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
      for (int tile_row = 0; tile_row < ROWS; tile_row++) begin
        if (read_row_q == ROW_W'(unsigned'(tile_row))) begin
          read_data = read_data | row_data[tile_row][WIDTH-1:0];
        end
      end
    end

  end
`endif

endmodule
