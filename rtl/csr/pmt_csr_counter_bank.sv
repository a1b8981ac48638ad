// =============================================================================
// pmt_csr_counter_bank.sv : one unit's counters with read-modify-write
// =============================================================================

module pmt_csr_counter_bank
  import pmt_csr_map_pkg::*;
(
    input  logic                   clk,
    input  logic                   reset,
    input  logic                   increment_valid,
    input  logic [BANK_ADDR_W-1:0] increment_address,
    input  logic                   read_request,
    input  logic [BANK_ADDR_W-1:0] read_address,
    output logic                   read_accept,
    output logic                   read_done,
    output logic [           31:0] read_value,
    output logic                   read_error,
    input  logic                   scrub_tick,
    output logic                   scrub_corrected,
    output logic                   scrub_uncorrectable,
    output logic                   ready,
    output logic                   lost,
    output logic                   restarted,
    output logic [BANK_ADDR_W-1:0] restarted_address
);

  // ---------------------------------------------------------------------------
  // Clear after reset
  // ---------------------------------------------------------------------------
  localparam logic [BANK_ADDR_W-1:0] LAST_ADDRESS = BANK_ADDR_W'(unsigned'(BANK_DEPTH - 1));

  logic [BANK_ADDR_W-1:0] clear_address;
  logic                   clearing;
  logic                   clear_write;

  // ---------------------------------------------------------------------------
  // Issue stage
  // ---------------------------------------------------------------------------
  logic                   increment_take;
  logic                   read_go;
  logic                   issue_valid;
  logic [BANK_ADDR_W-1:0] issue_address;

  // Increments of words the clear has not reached are dropped, because the clear would
  // overwrite them later.
  assign increment_take = increment_valid && (!clearing || increment_address < clear_address);
  assign lost = increment_valid && !increment_take;
  assign read_go = read_request && !clearing &&
      (!increment_valid || increment_address == read_address);
  assign read_accept = read_go;
  assign issue_valid = increment_take || read_go;
  assign issue_address = increment_take ? increment_address : read_address;

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  logic                   fetch_valid;
  logic                   fetch_increment;
  logic                   fetch_read;
  logic [BANK_ADDR_W-1:0] fetch_address;

  logic                   update_valid;
  logic                   update_increment;
  logic                   update_read;
  logic [BANK_ADDR_W-1:0] update_address;
  logic [           31:0] update_stored;
  logic                   update_corrected;
  logic                   update_uncorrectable;

  logic                   recent_valid         [2];
  logic [BANK_ADDR_W-1:0] recent_address       [2];
  logic [           31:0] recent_value         [2];

  logic [           31:0] ram_read_data;
  logic                   ram_corrected;
  logic                   ram_uncorrectable;

  always_ff @(posedge clk) begin
    if (reset) begin
      fetch_valid  <= 1'b0;
      update_valid <= 1'b0;
    end else begin
      fetch_valid  <= issue_valid;
      update_valid <= fetch_valid;
    end
  end

  always_ff @(posedge clk) begin
    fetch_increment      <= increment_take;
    fetch_read           <= read_go;
    fetch_address        <= issue_address;
    update_increment     <= fetch_increment;
    update_read          <= fetch_read;
    update_address       <= fetch_address;
    update_stored        <= ram_read_data;
    update_corrected     <= ram_corrected;
    update_uncorrectable <= ram_uncorrectable;
  end

  // ---------------------------------------------------------------------------
  // Update stage with forwarding
  // ---------------------------------------------------------------------------
  // The RAM read of an op misses the writes of the two ops ahead of it, so their
  // results are forwarded, the newer first.
  logic                   forward_newer;
  logic                   forward_older;
  logic                   forwarded;
  logic [           31:0] base;
  logic                   word_error;
  logic [           31:0] result;
  logic                   update_write;
  logic                   write_enable;
  logic [BANK_ADDR_W-1:0] write_address;
  logic [           31:0] write_data;

  assign forward_newer = recent_valid[0] && recent_address[0] == update_address;
  assign forward_older = recent_valid[1] && recent_address[1] == update_address;
  assign forwarded = forward_newer || forward_older;

  always_comb begin
    if (forward_newer) begin
      base = recent_value[0];
    end else if (forward_older) begin
      base = recent_value[1];
    end else begin
      base = update_stored;
    end
  end

  assign word_error = !forwarded && update_uncorrectable;
  assign result = word_error ? 32'(update_increment) : base + 32'(update_increment);
  assign update_write = update_valid &&
      (update_increment || word_error || (!forwarded && update_corrected));

  assign clear_write = clearing && !update_write;
  assign write_enable = update_write || clear_write;
  assign write_address = update_write ? update_address : clear_address;
  assign write_data = update_write ? result : '0;

  always_ff @(posedge clk) begin
    if (reset) begin
      recent_valid[0] <= 1'b0;
      recent_valid[1] <= 1'b0;
    end else begin
      recent_valid[0] <= write_enable;
      recent_valid[1] <= recent_valid[0];
    end
  end

  always_ff @(posedge clk) begin
    recent_address[0] <= write_address;
    recent_value[0]   <= write_data;
    recent_address[1] <= recent_address[0];
    recent_value[1]   <= recent_value[0];
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      clearing      <= 1'b1;
      clear_address <= '0;
    end else if (clear_write) begin
      clear_address <= clear_address + 1'b1;
      if (clear_address == LAST_ADDRESS) begin
        clearing <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  pmt_ecc_ram #(
      .DATA_W(32),
      .DEPTH (BANK_DEPTH)
  ) u_ram (
      .clk                (clk),
      .reset              (reset),
      .write_enable       (write_enable),
      .write_address      (write_address),
      .write_data         (write_data),
      .read_enable        (issue_valid),
      .read_address       (issue_address),
      .read_data          (ram_read_data),
      .read_corrected     (ram_corrected),
      .read_uncorrectable (ram_uncorrectable),
      .scrub_tick         (scrub_tick),
      .scrub_corrected    (scrub_corrected),
      .scrub_uncorrectable(scrub_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign ready             = !clearing;
  assign read_done         = update_valid && update_read;
  assign read_value        = result;
  assign read_error        = word_error;
  assign restarted         = update_valid && word_error;
  assign restarted_address = update_address;

endmodule
