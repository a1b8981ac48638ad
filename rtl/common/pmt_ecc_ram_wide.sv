// =============================================================================
// pmt_ecc_ram_wide.sv : RAM of coded granules, decoded by its owner
// =============================================================================

module pmt_ecc_ram_wide #(
    parameter  int GRANULE_W = 16,
    parameter  int GRANULES  = 16,
    parameter  int DEPTH     = 32,
    localparam int ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int SELECT_W  = (GRANULES > 1) ? $clog2(GRANULES) : 1,
    localparam int PIECE_W   = pmt_secded_pkg::code_width(GRANULE_W),
    localparam int CODE_W    = GRANULES * PIECE_W
) (
    input logic clk,
    input logic reset,

    input logic              write_enable,
    input logic [ADDR_W-1:0] write_address,
    input logic [CODE_W-1:0] write_code,

    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [CODE_W-1:0] read_code,

    input  logic scrub_tick,
    output logic scrub_corrected,
    output logic scrub_uncorrectable
);

  // ---------------------------------------------------------------------------
  // Scrub sequencing, one granule per step
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SCRUB_IDLE,
    SCRUB_PENDING,
    SCRUB_CHECK
  } scrub_state_t;

  scrub_state_t                 scrub_state;
  logic         [   ADDR_W-1:0] scrub_address;
  logic         [ SELECT_W-1:0] scrub_granule;
  logic                         scrub_retry;
  logic                         scrub_read;
  logic                         scrub_check;
  logic                         scrub_write;
  logic                         scrub_advance;
  logic                         needs_fix;
  logic         [GRANULE_W-1:0] fixed_data;
  logic         [  PIECE_W-1:0] fixed_piece;
  logic                         decoded_corrected;
  logic                         decoded_uncorrectable;

  assign scrub_read = (scrub_state == SCRUB_PENDING) && !read_enable && !write_enable;
  assign scrub_check = scrub_state == SCRUB_CHECK;
  assign needs_fix = scrub_check && decoded_corrected;

  // A user write to the word wins, one to another word makes the step retry
  assign scrub_write = needs_fix && !write_enable;
  assign scrub_advance = scrub_check
                         && (!needs_fix || !write_enable || write_address == scrub_address);

  always_ff @(posedge clk) begin
    if (reset) begin
      scrub_state   <= SCRUB_IDLE;
      scrub_address <= '0;
      scrub_granule <= '0;
      scrub_retry   <= 1'b0;
    end else begin
      case (scrub_state)
        SCRUB_IDLE: begin
          if (scrub_tick) begin
            scrub_state <= SCRUB_PENDING;
          end
        end
        SCRUB_PENDING: begin
          if (scrub_read) begin
            scrub_state <= SCRUB_CHECK;
          end
        end
        default: begin
          if (scrub_advance) begin
            scrub_state <= SCRUB_IDLE;
            scrub_retry <= 1'b0;
            if (scrub_granule == SELECT_W'(GRANULES - 1)) begin
              scrub_granule <= '0;
              scrub_address <= (scrub_address == ADDR_W'(DEPTH - 1)) ? '0 : scrub_address + 1'b1;
            end else begin
              scrub_granule <= scrub_granule + 1'b1;
            end
          end else begin
            scrub_state <= SCRUB_PENDING;
            scrub_retry <= 1'b1;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  logic [CODE_W-1:0] patched;

  pmt_ram_1r1w #(
      .WIDTH(CODE_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk          (clk),
      .write_enable (write_enable || scrub_write),
      .write_address(write_enable ? write_address : scrub_address),
      .write_data   (write_enable ? write_code : patched),
      .read_enable  (read_enable || scrub_read),
      .read_address (read_enable ? read_address : scrub_address),
      .read_data    (read_code)
  );

  // ---------------------------------------------------------------------------
  // Check of one granule, and the word with that granule corrected
  // ---------------------------------------------------------------------------
  logic [PIECE_W-1:0] read_piece[GRANULES];

  for (genvar granule = 0; granule < GRANULES; granule++) begin : g_piece
    assign read_piece[granule] = read_code[granule*PIECE_W+:PIECE_W];
  end

  pmt_secded_dec #(
      .DATA_W(GRANULE_W)
  ) u_decoder (
      .codeword     (read_piece[scrub_granule]),
      .data         (fixed_data),
      .corrected    (decoded_corrected),
      .uncorrectable(decoded_uncorrectable)
  );

  pmt_secded_enc #(
      .DATA_W(GRANULE_W)
  ) u_encoder (
      .data    (fixed_data),
      .codeword(fixed_piece)
  );

  for (genvar granule = 0; granule < GRANULES; granule++) begin : g_patch
    assign patched[granule*PIECE_W+:PIECE_W] = (scrub_granule == SELECT_W'(granule)) ?
        fixed_piece : read_piece[granule];
  end

  // ---------------------------------------------------------------------------
  // Reports
  // ---------------------------------------------------------------------------
  assign scrub_corrected     = scrub_check && !scrub_retry && decoded_corrected;
  assign scrub_uncorrectable = scrub_check && decoded_uncorrectable;

endmodule
