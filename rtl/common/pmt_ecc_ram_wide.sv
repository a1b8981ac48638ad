// =============================================================================
// pmt_ecc_ram_wide.sv : banks of coded granules, decoded by their owner
// =============================================================================

module pmt_ecc_ram_wide #(
    parameter  int GRANULE_W = 16,
    parameter  int GRANULES  = 16,
    parameter  int DEPTH     = 32,
    parameter  int BANKS     = 1,
    localparam int ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int SELECT_W  = (GRANULES > 1) ? $clog2(GRANULES) : 1,
    localparam int PIECE_W   = pmt_secded_pkg::code_width(GRANULE_W),
    localparam int CODE_W    = GRANULES * PIECE_W
) (
    input logic clk,
    input logic reset,

    // Banks share the address and the coded word
    input logic [ BANKS-1:0] write_enable,
    input logic [ADDR_W-1:0] write_address,
    input logic [CODE_W-1:0] write_code,

    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [CODE_W-1:0] read_code   [BANKS],

    input  logic             scrub_tick,
    output logic [BANKS-1:0] scrub_corrected,
    output logic [BANKS-1:0] scrub_uncorrectable
);

  // ---------------------------------------------------------------------------
  // Scrub sequencing, one granule of every bank per step
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SCRUB_IDLE,
    SCRUB_PENDING,
    SCRUB_CHECK
  } scrub_state_t;

  scrub_state_t                scrub_state;
  logic         [  ADDR_W-1:0] scrub_address;
  logic         [SELECT_W-1:0] scrub_granule;
  logic                        scrub_retry;
  logic         [   BANKS-1:0] scrub_written;
  logic                        scrub_read;
  logic                        scrub_check;
  logic                        scrub_write;
  logic                        scrub_advance;
  logic                        user_write;
  logic         [   BANKS-1:0] decoded_corrected;
  logic         [   BANKS-1:0] decoded_uncorrectable;
  logic         [   BANKS-1:0] needs_fix;
  logic         [   BANKS-1:0] fix_bank;
  logic         [   BANKS-1:0] fix_left;

  assign user_write = |write_enable;
  assign scrub_read = (scrub_state == SCRUB_PENDING) && !read_enable && !user_write;
  assign scrub_check = scrub_state == SCRUB_CHECK;
  assign needs_fix = (scrub_check ? decoded_corrected : '0) & ~scrub_written;

  // One bank is written back per cycle, lowest first
  assign fix_bank = needs_fix & (~needs_fix + 1'b1);
  assign fix_left = needs_fix & ~fix_bank;

  // A bank that still needs its fix makes the step read the word again. A
  // bank already written back is not fixed twice, so a hard fault cannot hold
  // the scrub on one word.
  assign scrub_write = (|needs_fix) && !user_write;
  assign scrub_advance = (scrub_check && !(|needs_fix)) || (scrub_write && !(|fix_left));

  always_ff @(posedge clk) begin
    if (reset) begin
      scrub_state   <= SCRUB_IDLE;
      scrub_address <= '0;
      scrub_granule <= '0;
      scrub_retry   <= 1'b0;
      scrub_written <= '0;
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
            scrub_state   <= SCRUB_IDLE;
            scrub_retry   <= 1'b0;
            scrub_written <= '0;
            if (scrub_granule == SELECT_W'(GRANULES - 1)) begin
              scrub_granule <= '0;
              scrub_address <= (scrub_address == ADDR_W'(DEPTH - 1)) ? '0 : scrub_address + 1'b1;
            end else begin
              scrub_granule <= scrub_granule + 1'b1;
            end
          end else begin
            scrub_state <= SCRUB_PENDING;
            scrub_retry <= 1'b1;
            if (scrub_write) begin
              scrub_written <= scrub_written | fix_bank;
            end
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Check of one granule in each bank
  // ---------------------------------------------------------------------------
  logic [PIECE_W-1:0] fixed_piece[BANKS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_check
    logic [  PIECE_W-1:0] read_piece [GRANULES];
    logic [GRANULE_W-1:0] fixed_data;

    for (genvar granule = 0; granule < GRANULES; granule++) begin : g_piece
      assign read_piece[granule] = read_code[bank][granule*PIECE_W+:PIECE_W];
    end

    pmt_secded_dec #(
        .DATA_W(GRANULE_W)
    ) u_decoder (
        .codeword     (read_piece[scrub_granule]),
        .data         (fixed_data),
        .corrected    (decoded_corrected[bank]),
        .uncorrectable(decoded_uncorrectable[bank])
    );

    pmt_secded_enc #(
        .DATA_W(GRANULE_W)
    ) u_encoder (
        .data    (fixed_data),
        .codeword(fixed_piece[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Word of the fixed bank with its granule corrected
  // ---------------------------------------------------------------------------
  logic [ CODE_W-1:0] fix_word;
  logic [PIECE_W-1:0] fix_piece;
  logic [ CODE_W-1:0] patched;

  always_comb begin
    fix_word  = '0;
    fix_piece = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (fix_bank[bank]) begin
        fix_word  = fix_word | read_code[bank];
        fix_piece = fix_piece | fixed_piece[bank];
      end
    end
  end

  for (genvar granule = 0; granule < GRANULES; granule++) begin : g_patch
    assign patched[granule*PIECE_W+:PIECE_W] = (scrub_granule == SELECT_W'(granule)) ?
        fix_piece : fix_word[granule*PIECE_W+:PIECE_W];
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    pmt_ram_1r1w #(
        .WIDTH(CODE_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk          (clk),
        .write_enable (write_enable[bank] || (scrub_write && fix_bank[bank])),
        .write_address(user_write ? write_address : scrub_address),
        .write_data   (user_write ? write_code : patched),
        .read_enable  (read_enable || scrub_read),
        .read_address (read_enable ? read_address : scrub_address),
        .read_data    (read_code[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Reports
  // ---------------------------------------------------------------------------
  assign scrub_corrected     = (scrub_check && !scrub_retry) ? decoded_corrected : '0;
  assign scrub_uncorrectable = (scrub_check && !scrub_retry) ? decoded_uncorrectable : '0;

endmodule
