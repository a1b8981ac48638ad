// =============================================================================
// pmt_sb1_tile.sv : one tile buffer copy with registered outputs
// =============================================================================

module pmt_sb1_tile #(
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

    input logic              write_enable,
    input logic [ADDR_W-1:0] write_address,
    input logic [CODE_W-1:0] write_code,

    input  logic                 read_enable,
    input  logic [   ADDR_W-1:0] read_address,
    input  logic [ SELECT_W-1:0] read_granule,
    output logic [GRANULE_W-1:0] read_data,
    output logic                 read_corrected,
    output logic                 read_uncorrectable,

    input  logic                scrub_read,
    input  logic [  ADDR_W-1:0] scrub_address,
    input  logic [SELECT_W-1:0] scrub_granule,
    input  logic                fix_write,
    output logic                decoded_corrected,
    output logic                decoded_uncorrectable
);

  logic [GRANULE_W-1:0] data;
  logic                 corrected;
  logic                 uncorrectable;
  logic                 any_corrected;
  logic                 any_uncorrectable;

  pmt_ecc_ram_granule #(
      .GRANULE_W(GRANULE_W),
      .GRANULES (GRANULES),
      .DEPTH    (DEPTH)
  ) u_ram (
      .clk                  (clk),
      .reset                (reset),
      .write_enable         (write_enable),
      .write_address        (write_address),
      .write_code           (write_code),
      .read_enable          (read_enable),
      .read_address         (read_address),
      .read_granule         (read_granule),
      .read_data            (data),
      .read_corrected       (corrected),
      .read_uncorrectable   (uncorrectable),
      .scrub_read           (scrub_read),
      .scrub_address        (scrub_address),
      .scrub_granule        (scrub_granule),
      .fix_write            (fix_write),
      .decoded_corrected    (any_corrected),
      .decoded_uncorrectable(any_uncorrectable)
  );

  // Output register
  // The decoded word leaves from flops, so the copy is a layout partition of
  // its own. It lands two cycles after the read.
  always_ff @(posedge clk) begin
    read_data <= data;
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      read_corrected        <= 1'b0;
      read_uncorrectable    <= 1'b0;
      decoded_corrected     <= 1'b0;
      decoded_uncorrectable <= 1'b0;
    end else begin
      read_corrected        <= corrected;
      read_uncorrectable    <= uncorrectable;
      decoded_corrected     <= any_corrected;
      decoded_uncorrectable <= any_uncorrectable;
    end
  end

endmodule
