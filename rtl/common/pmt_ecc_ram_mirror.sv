// =============================================================================
// pmt_ecc_ram_mirror.sv : two SECDED copies with repair from the good one
// =============================================================================

module pmt_ecc_ram_mirror #(
    parameter  int DATA_W = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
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
    output logic              read_repaired,
    output logic              read_uncorrectable,
    input  logic              scrub_tick,
    output logic              scrub_corrected,
    output logic              scrub_repaired,
    output logic              scrub_uncorrectable,
    output logic [ADDR_W-1:0] check_address
);

  // ---------------------------------------------------------------------------
  // Scrub sequencing
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SCRUB_IDLE,
    SCRUB_PENDING,
    SCRUB_CHECK
  } scrub_state_t;

  scrub_state_t              scrub_state;
  logic         [ADDR_W-1:0] scrub_address;
  logic                      scrub_read;
  logic                      scrub_check;

  logic                      user_check;
  logic         [ADDR_W-1:0] access_address;
  logic                      access_overwritten;

  logic                      fix_valid;
  logic         [ADDR_W-1:0] fix_address;
  logic         [DATA_W-1:0] fix_data;
  logic                      fix_write;

  // The scrub read waits for a free write-back register and for the check of
  // a user read, so that a scrub check can always queue its write-back.
  assign scrub_read  = (scrub_state == SCRUB_PENDING) && !read_enable && !write_enable && !fix_valid
                       && !user_check;
  assign scrub_check = scrub_state == SCRUB_CHECK;

  always_ff @(posedge clk) begin
    if (reset) begin
      scrub_state   <= SCRUB_IDLE;
      scrub_address <= '0;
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
          scrub_state   <= SCRUB_IDLE;
          scrub_address <= (scrub_address == ADDR_W'(DEPTH - 1)) ? '0 : scrub_address + 1'b1;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Access tracking
  // ---------------------------------------------------------------------------
  logic [ADDR_W-1:0] ram_read_address;

  assign ram_read_address = read_enable ? read_address : scrub_address;

  always_ff @(posedge clk) begin
    if (reset) begin
      user_check         <= 1'b0;
      access_address     <= '0;
      access_overwritten <= 1'b0;
    end else begin
      user_check <= read_enable;
      if (read_enable || scrub_read) begin
        access_address     <= ram_read_address;
        access_overwritten <= write_enable && write_address == ram_read_address;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Storage, two copies
  // ---------------------------------------------------------------------------
  // Each copy is a plain ECC RAM whose own scrubber stays idle. The mirror
  // scrubs through the read port so that a word can be repaired from the other
  // copy.
  logic              ram_write;
  logic [ADDR_W-1:0] ram_write_address;
  logic [DATA_W-1:0] ram_write_data;
  logic [DATA_W-1:0] decoded               [2];
  logic [       1:0] decoded_corrected;
  logic [       1:0] decoded_uncorrectable;

  assign ram_write         = write_enable || fix_write;
  assign ram_write_address = write_enable ? write_address : fix_address;
  assign ram_write_data    = write_enable ? write_data : fix_data;

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    pmt_ecc_ram #(
        .DATA_W(DATA_W),
        .DEPTH (DEPTH)
    ) u_copy (
        .clk                (clk),
        .reset              (reset),
        .write_enable       (ram_write),
        .write_address      (ram_write_address),
        .write_data         (ram_write_data),
        .read_enable        (read_enable || scrub_read),
        .read_address       (ram_read_address),
        .read_data          (decoded[copy]),
        .read_corrected     (decoded_corrected[copy]),
        .read_uncorrectable (decoded_uncorrectable[copy]),
        .scrub_tick         (1'b0),
        // Scrub is off in each copy; the repair path reports instead
        /* verilator lint_off PINCONNECTEMPTY */
        .scrub_corrected    (),
        .scrub_uncorrectable()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // ---------------------------------------------------------------------------
  // Check of both copies
  // ---------------------------------------------------------------------------
  logic good;
  logic needs_fix;
  logic repaired;
  logic lost;

  assign good      = !(&decoded_uncorrectable);
  assign lost      = &decoded_uncorrectable;
  assign repaired  = good && (|decoded_uncorrectable);
  assign needs_fix = good && ((|decoded_corrected) || (|decoded_uncorrectable));

  assign read_data = decoded_uncorrectable[0] ? decoded[1] : decoded[0];

  // ---------------------------------------------------------------------------
  // Write-back of the good value into both copies
  // ---------------------------------------------------------------------------
  logic fix_request;

  assign fix_request = (user_check || scrub_check) && needs_fix && !access_overwritten
                       && !(write_enable && write_address == access_address);
  assign fix_write = fix_valid && !write_enable;

  always_ff @(posedge clk) begin
    if (reset) begin
      fix_valid   <= 1'b0;
      fix_address <= '0;
      fix_data    <= '0;
    end else if (fix_valid) begin
      // A user write to the same word wins over the write-back
      if (fix_write || (write_enable && write_address == fix_address)) begin
        fix_valid <= 1'b0;
      end
    end else if (fix_request) begin
      fix_valid   <= 1'b1;
      fix_address <= access_address;
      fix_data    <= read_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Reports
  // ---------------------------------------------------------------------------
  assign read_corrected      = user_check && needs_fix;
  assign read_repaired       = user_check && repaired;
  assign read_uncorrectable  = user_check && lost;
  assign scrub_corrected     = scrub_check && needs_fix;
  assign scrub_repaired      = scrub_check && repaired;
  assign scrub_uncorrectable = scrub_check && lost;
  assign check_address       = access_address;

endmodule
