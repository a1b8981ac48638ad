// =============================================================================
// pmt_rob_pool.sv : spectrum buffer pool with its read port
// =============================================================================

module pmt_rob_pool
  import pmt_pkg::*;
#(
    localparam int WORD_W = $clog2(NUM_CHANNELS / 8),
    localparam int ADDR_W = $clog2(POOL_BUFFERS * (NUM_CHANNELS / 8))
) (
    input  logic                 clk,
    input  logic                 reset,
    input  logic                 write_enable,
    input  logic    [ADDR_W-1:0] write_address,
    input  logic    [      63:0] write_data,
    input  logic                 read_valid,
    input  buffer_t              read_buffer,
    input  logic    [WORD_W-1:0] read_word,
    output logic                 read_data_valid,
    output logic    [      63:0] read_data,
    output logic                 read_error,
    output logic                 read_corrected,
    output logic    [BUFFER_W:0] cleared_buffers,
    input  logic                 scrub_tick,
    output logic                 scrub_corrected,
    output logic                 scrub_uncorrectable
);

  localparam int DEPTH = POOL_BUFFERS * (NUM_CHANNELS / 8);

  logic [ADDR_W-1:0] read_address;
  logic              ram_read_q;
  logic [      63:0] ram_data;
  logic              ram_corrected;
  logic              ram_uncorrectable;
  logic              clearing;
  logic [ADDR_W-1:0] clear_address;
  logic              clear_write;

  assign read_address = {read_buffer, read_word};

  // ---------------------------------------------------------------------------
  // Clear after reset
  // ---------------------------------------------------------------------------
  // The sweep writes in cycles without a payload write. A buffer is handed out
  // only once the sweep has passed it, so no payload word is ever overwritten.
  assign clear_write = clearing && !write_enable;
  assign cleared_buffers = clearing ? (BUFFER_W + 1)'(clear_address[ADDR_W-1:WORD_W])
      : (BUFFER_W + 1)'(unsigned'(POOL_BUFFERS));

  always_ff @(posedge clk) begin
    if (reset) begin
      clearing      <= 1'b1;
      clear_address <= '0;
    end else if (clear_write) begin
      clear_address <= clear_address + 1'b1;
      if (clear_address == ADDR_W'(DEPTH - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  pmt_ecc_ram #(
      .DATA_W(64),
      .DEPTH (DEPTH)
  ) u_ram (
      .clk                (clk),
      .reset              (reset),
      .write_enable       (write_enable || clear_write),
      .write_address      (write_enable ? write_address : clear_address),
      .write_data         (write_enable ? write_data : '0),
      .read_enable        (read_valid),
      .read_address       (read_address),
      .read_data          (ram_data),
      .read_corrected     (ram_corrected),
      .read_uncorrectable (ram_uncorrectable),
      .scrub_tick         (scrub_tick && !clearing),
      .scrub_corrected    (scrub_corrected),
      .scrub_uncorrectable(scrub_uncorrectable)
  );

  // Read response register, two cycles after read_valid
  always_ff @(posedge clk) begin
    if (reset) begin
      ram_read_q      <= 1'b0;
      read_data_valid <= 1'b0;
      read_data       <= '0;
      read_error      <= 1'b0;
      read_corrected  <= 1'b0;
    end else begin
      ram_read_q      <= read_valid;
      read_data_valid <= ram_read_q;
      read_data       <= ram_data;
      read_error      <= ram_read_q && ram_uncorrectable;
      read_corrected  <= ram_read_q && ram_corrected;
    end
  end


endmodule
