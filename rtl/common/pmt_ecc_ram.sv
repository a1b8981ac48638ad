// =============================================================================
// pmt_ecc_ram.sv : SECDED-protected 1R1W RAM with scrubbing
// =============================================================================

module pmt_ecc_ram #(
    parameter  int DATA_W         = 64,
    parameter  int DEPTH          = 64,
    parameter  int MACRO_MIN_BITS = 4096,
    localparam int ADDR_W         = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              reset,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_address,
    input  logic [DATA_W-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [DATA_W-1:0] read_data,
    output logic              read_corrected,
    output logic              read_uncorrectable,
    input  logic              scrub_tick,
    output logic              scrub_corrected,
    output logic              scrub_uncorrectable
);

  localparam int CODE_W = pmt_secded_pkg::code_width(DATA_W);

  // ---------------------------------------------------------------------------
  // Scrub sequencing
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SCRUB_IDLE,
    SCRUB_PENDING,
    SCRUB_CHECK,
    SCRUB_WRITE_BACK
  } scrub_state_t;

  scrub_state_t              scrub_state;
  logic         [ADDR_W-1:0] scrub_address;
  logic         [DATA_W-1:0] scrub_fixed;
  logic                      scrub_read;
  logic                      scrub_write;
  logic                      user_read_q;

  logic         [CODE_W-1:0] write_code;
  logic         [CODE_W-1:0] fixed_code;
  logic         [CODE_W-1:0] read_code;
  logic         [DATA_W-1:0] decoded;
  logic                      decoded_corrected;
  logic                      decoded_uncorrectable;

  assign scrub_read  = (scrub_state == SCRUB_PENDING) && !read_enable && !write_enable;
  assign scrub_write = (scrub_state == SCRUB_WRITE_BACK) && !write_enable;

  always_ff @(posedge clk) begin
    if (reset) begin
      scrub_state   <= SCRUB_IDLE;
      scrub_address <= '0;
      scrub_fixed   <= '0;
      user_read_q   <= 1'b0;
    end else begin
      user_read_q <= read_enable;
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
        SCRUB_CHECK: begin
          scrub_fixed <= decoded;
          if (decoded_corrected && !(write_enable && write_address == scrub_address)) begin
            scrub_state <= SCRUB_WRITE_BACK;
          end else begin
            scrub_state   <= SCRUB_IDLE;
            scrub_address <= (scrub_address == ADDR_W'(DEPTH - 1)) ? '0 : scrub_address + 1'b1;
          end
        end
        default: begin
          // A user write to the scrubbed word wins over the write-back
          if (write_enable && write_address == scrub_address) begin
            scrub_state   <= SCRUB_IDLE;
            scrub_address <= (scrub_address == ADDR_W'(DEPTH - 1)) ? '0 : scrub_address + 1'b1;
          end else if (scrub_write) begin
            scrub_state   <= SCRUB_IDLE;
            scrub_address <= (scrub_address == ADDR_W'(DEPTH - 1)) ? '0 : scrub_address + 1'b1;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  pmt_secded_enc #(
      .DATA_W(DATA_W)
  ) u_write_encoder (
      .data    (write_data),
      .codeword(write_code)
  );

  pmt_secded_enc #(
      .DATA_W(DATA_W)
  ) u_scrub_encoder (
      .data    (scrub_fixed),
      .codeword(fixed_code)
  );

  pmt_ram_1r1w #(
      .WIDTH         (CODE_W),
      .DEPTH         (DEPTH),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_ram (
      .clk          (clk),
      .write_enable (write_enable || scrub_write),
      .write_address(write_enable ? write_address : scrub_address),
      .write_data   (write_enable ? write_code : fixed_code),
      .read_enable  (read_enable || scrub_read),
      .read_address (read_enable ? read_address : scrub_address),
      .read_data    (read_code)
  );

  pmt_secded_dec #(
      .DATA_W(DATA_W)
  ) u_decoder (
      .codeword     (read_code),
      .data         (decoded),
      .corrected    (decoded_corrected),
      .uncorrectable(decoded_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign read_data           = decoded;
  assign read_corrected      = user_read_q && decoded_corrected;
  assign read_uncorrectable  = user_read_q && decoded_uncorrectable;
  assign scrub_corrected     = (scrub_state == SCRUB_CHECK) && decoded_corrected;
  assign scrub_uncorrectable = (scrub_state == SCRUB_CHECK) && decoded_uncorrectable;

endmodule
