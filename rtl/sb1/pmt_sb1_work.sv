// =============================================================================
// pmt_sb1_work.sv : stage-1 work buffers, two copies per lane
// =============================================================================

module pmt_sb1_work #(
    parameter  int LANES   = 16,
    parameter  int DATA_W  = 19,
    parameter  int DEPTH   = 1024,
    localparam int ADDR_W  = $clog2(DEPTH),
    localparam int PIECE_W = pmt_secded_pkg::code_width(DATA_W)
) (
    input logic clk,
    input logic reset,

    // Row of lane sums, the same word for both copies
    input logic                          write_enable,
    input logic [ADDR_W-1:0]             write_address,
    input logic [ LANES-1:0][DATA_W-1:0] write_data,

    // First source, one address for every lane
    input  logic [ LANES-1:0]             read_enable_a,
    input  logic [ADDR_W-1:0]             read_address_a,
    output logic [ LANES-1:0][DATA_W-1:0] read_data_a,
    output logic [ LANES-1:0]             corrected_a,
    output logic [ LANES-1:0]             uncorrectable_a,

    // Second source, one address per bank
    input  logic [ LANES-1:0]             read_enable_b,
    input  logic [ADDR_W-1:0]             read_address_b [LANES],
    output logic [ LANES-1:0][DATA_W-1:0] read_data_b,
    output logic [ LANES-1:0]             corrected_b,
    output logic [ LANES-1:0]             uncorrectable_b,

    // Copy 2l is the first source of lane l, copy 2l + 1 the second
    input  logic               scrub_tick,
    output logic [2*LANES-1:0] scrub_corrected,
    output logic [2*LANES-1:0] scrub_uncorrectable
);

  // ---------------------------------------------------------------------------
  // Scrub walker, one word of every copy per step
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SCRUB_IDLE,
    SCRUB_PENDING,
    SCRUB_CHECK
  } scrub_state_t;

  scrub_state_t              scrub_state;
  logic         [ADDR_W-1:0] scrub_address;
  logic                      scrub_retry;
  logic                      scrub_read;
  logic                      scrub_check;
  logic                      scrub_advance;
  logic                      overwritten;
  logic         [ LANES-1:0] fix_a;
  logic         [ LANES-1:0] fix_b;
  logic                      fix_write;

  logic         [ LANES-1:0] decoded_corrected_a;
  logic         [ LANES-1:0] decoded_corrected_b;
  logic         [ LANES-1:0] decoded_uncorrectable_a;
  logic         [ LANES-1:0] decoded_uncorrectable_b;
  logic         [ LANES-1:0] user_read_a;
  logic         [ LANES-1:0] user_read_b;

  assign scrub_read  = (scrub_state == SCRUB_PENDING) && !(|read_enable_a) && !(|read_enable_b)
                       && !write_enable;
  assign scrub_check = scrub_state == SCRUB_CHECK;
  assign overwritten = write_enable && write_address == scrub_address;

  // The write-back goes in the check cycle, while the RAM outputs still hold
  // the scrubbed word. A user write to the word wins, and a user write to
  // another word sends the step back for a second read without a report.
  assign fix_a = {LANES{scrub_check}} & decoded_corrected_a;
  assign fix_b = {LANES{scrub_check}} & decoded_corrected_b;
  assign fix_write = (|fix_a || |fix_b) && !write_enable;

  assign scrub_advance = scrub_check && (!(|fix_a || |fix_b) || fix_write || overwritten);

  always_ff @(posedge clk) begin
    if (reset) begin
      scrub_state   <= SCRUB_IDLE;
      scrub_address <= '0;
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
            scrub_state   <= SCRUB_IDLE;
            scrub_retry   <= 1'b0;
            scrub_address <= (scrub_address == ADDR_W'(DEPTH - 1)) ? '0 : scrub_address + 1'b1;
          end else begin
            scrub_state <= SCRUB_PENDING;
            scrub_retry <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      user_read_a <= '0;
      user_read_b <= '0;
    end else begin
      user_read_a <= read_enable_a;
      user_read_b <= read_enable_b;
    end
  end

  // ---------------------------------------------------------------------------
  // Encoders, shared by both copies and the write-back
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][ DATA_W-1:0] encoder_data;
  logic [LANES-1:0][PIECE_W-1:0] write_code;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_encode
    always_comb begin
      if (write_enable) begin
        encoder_data[lane] = write_data[lane];
      end else if (fix_a[lane]) begin
        encoder_data[lane] = read_data_a[lane];
      end else begin
        encoder_data[lane] = read_data_b[lane];
      end
    end

    pmt_secded_enc #(
        .DATA_W(DATA_W)
    ) u_encoder (
        .data    (encoder_data[lane]),
        .codeword(write_code[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // First copies, one wide RAM
  // ---------------------------------------------------------------------------
  // A write-back rewrites the granules it did not correct with the code just
  // read, so that a double-bit error in another lane stays detectable.
  logic [LANES-1:0][PIECE_W-1:0] code_a;
  logic [LANES-1:0][PIECE_W-1:0] rewrite_a;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      rewrite_a[lane] = (write_enable || fix_a[lane]) ? write_code[lane] : code_a[lane];
    end
  end

  pmt_ram_1r1w #(
      .WIDTH(LANES * PIECE_W),
      .DEPTH(DEPTH)
  ) u_ram_a (
      .clk          (clk),
      .write_enable (write_enable || (fix_write && |fix_a)),
      .write_address(write_enable ? write_address : scrub_address),
      .write_data   (rewrite_a),
      .read_enable  (|read_enable_a || scrub_read),
      .read_address (scrub_read ? scrub_address : read_address_a),
      .read_data    (code_a)
  );

  // ---------------------------------------------------------------------------
  // Second copies, one RAM per bank
  // ---------------------------------------------------------------------------
  logic [PIECE_W-1:0] code_b[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_copy_b
    pmt_ram_1r1w #(
        .WIDTH(PIECE_W),
        .DEPTH(DEPTH)
    ) u_ram_b (
        .clk          (clk),
        .write_enable (write_enable || (fix_write && fix_b[lane])),
        .write_address(write_enable ? write_address : scrub_address),
        .write_data   (write_code[lane]),
        .read_enable  (read_enable_b[lane] || scrub_read),
        .read_address (scrub_read ? scrub_address : read_address_b[lane]),
        .read_data    (code_b[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Decoders, one per lane and copy
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < LANES; lane++) begin : g_decode
    pmt_secded_dec #(
        .DATA_W(DATA_W)
    ) u_decoder_a (
        .codeword     (code_a[lane]),
        .data         (read_data_a[lane]),
        .corrected    (decoded_corrected_a[lane]),
        .uncorrectable(decoded_uncorrectable_a[lane])
    );

    pmt_secded_dec #(
        .DATA_W(DATA_W)
    ) u_decoder_b (
        .codeword     (code_b[lane]),
        .data         (read_data_b[lane]),
        .corrected    (decoded_corrected_b[lane]),
        .uncorrectable(decoded_uncorrectable_b[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Reports
  // ---------------------------------------------------------------------------
  assign corrected_a     = user_read_a & decoded_corrected_a;
  assign corrected_b     = user_read_b & decoded_corrected_b;
  assign uncorrectable_a = user_read_a & decoded_uncorrectable_a;
  assign uncorrectable_b = user_read_b & decoded_uncorrectable_b;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      scrub_corrected[2*lane]       = scrub_check && !scrub_retry && decoded_corrected_a[lane];
      scrub_corrected[2*lane+1]     = scrub_check && !scrub_retry && decoded_corrected_b[lane];
      scrub_uncorrectable[2*lane]   = scrub_check && !scrub_retry && decoded_uncorrectable_a[lane];
      scrub_uncorrectable[2*lane+1] = scrub_check && !scrub_retry && decoded_uncorrectable_b[lane];
    end
  end

endmodule
