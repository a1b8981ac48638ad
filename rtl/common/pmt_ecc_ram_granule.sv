// =============================================================================
// pmt_ecc_ram_granule.sv : SECDED RAM of coded granules, one read at a time
// =============================================================================

module pmt_ecc_ram_granule #(
    parameter  int GRANULE_W = 32,
    parameter  int GRANULES  = 8,
    parameter  int DEPTH     = 128,
    localparam int ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int SELECT_W  = (GRANULES > 1) ? $clog2(GRANULES) : 1,
    localparam int PIECE_W   = pmt_secded_pkg::code_width(GRANULE_W),
    localparam int CODE_W    = GRANULES * PIECE_W
) (
    input logic clk,
    input logic reset,

    // Coded word, shared with the other RAMs of the owner
    input logic              write_enable,
    input logic [ADDR_W-1:0] write_address,
    input logic [CODE_W-1:0] write_code,

    input  logic                 read_enable,
    input  logic [   ADDR_W-1:0] read_address,
    input  logic [ SELECT_W-1:0] read_granule,
    output logic [GRANULE_W-1:0] read_data,
    output logic                 read_corrected,
    output logic                 read_uncorrectable,

    // Scrub steps of the owner, which shares one walker among its RAMs
    input  logic                scrub_read,
    input  logic [  ADDR_W-1:0] scrub_address,
    input  logic [SELECT_W-1:0] scrub_granule,
    input  logic                fix_write,
    output logic                decoded_corrected,
    output logic                decoded_uncorrectable
);

  // ---------------------------------------------------------------------------
  // Storage, one RAM per granule
  // ---------------------------------------------------------------------------
  // Only the granule being read is enabled, so the others hold their output.
  logic                user_read_q;
  logic [SELECT_W-1:0] granule_q;
  logic [ PIECE_W-1:0] piece_read  [GRANULES];

  always_ff @(posedge clk) begin
    if (reset) begin
      user_read_q <= 1'b0;
      granule_q   <= '0;
    end else begin
      user_read_q <= read_enable;
      if (read_enable) begin
        granule_q <= read_granule;
      end else if (scrub_read) begin
        granule_q <= scrub_granule;
      end
    end
  end

  for (genvar granule = 0; granule < GRANULES; granule++) begin : g_granule
    logic piece_write;
    logic piece_read_enable;

    assign piece_write = write_enable || (fix_write && scrub_granule == SELECT_W'(granule));
    assign piece_read_enable = (read_enable && read_granule == SELECT_W'(granule))
                               || (scrub_read && scrub_granule == SELECT_W'(granule));

    pmt_ram_1r1w #(
        .WIDTH(PIECE_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk          (clk),
        .write_enable (piece_write),
        .write_address(write_enable ? write_address : scrub_address),
        .write_data   (write_code[granule*PIECE_W+:PIECE_W]),
        .read_enable  (piece_read_enable),
        .read_address (read_enable ? read_address : scrub_address),
        .read_data    (piece_read[granule])
    );
  end

  pmt_secded_dec #(
      .DATA_W(GRANULE_W)
  ) u_decoder (
      .codeword     (piece_read[granule_q]),
      .data         (read_data),
      .corrected    (decoded_corrected),
      .uncorrectable(decoded_uncorrectable)
  );

  assign read_corrected     = user_read_q && decoded_corrected;
  assign read_uncorrectable = user_read_q && decoded_uncorrectable;

endmodule
