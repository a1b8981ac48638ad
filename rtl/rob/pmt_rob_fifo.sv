// =============================================================================
// pmt_rob_fifo.sv : show-ahead FIFO in an ECC RAM
// =============================================================================

module pmt_rob_fifo #(
    parameter  int WIDTH          = 16,
    parameter  int DEPTH          = 64,
    parameter  int MACRO_MIN_BITS = 4096,
    localparam int COUNT_W        = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               reset,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic               head_valid,
    output logic [  WIDTH-1:0] head_data,
    output logic               head_error,
    output logic [COUNT_W-1:0] count,
    output logic               corrected,
    output logic               error,
    input  logic               scrub_tick,
    output logic               scrub_corrected,
    output logic               scrub_uncorrectable
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [ ADDR_W-1:0] write_pointer;
  logic [ ADDR_W-1:0] read_pointer;
  logic [COUNT_W-1:0] stored;
  logic               read_pending;
  logic               bypass;
  logic               fetch;
  logic               ram_write;
  logic [  WIDTH-1:0] ram_data;
  logic               ram_corrected;
  logic               ram_uncorrectable;
  logic               clearing;
  logic [ ADDR_W-1:0] clear_address;
  logic               clear_write;
  logic               staged;
  logic [ ADDR_W-1:0] staged_address;
  logic [  WIDTH-1:0] staged_data;

  function automatic logic [ADDR_W-1:0] advance(input logic [ADDR_W-1:0] pointer);
    return (pointer == ADDR_W'(unsigned'(DEPTH - 1))) ? '0 : pointer + 1'b1;
  endfunction

  // Output stage
  // A push goes straight to the head register only when nothing older waits.
  // Other pushes are staged one cycle before the RAM write, to keep the ECC
  // encoder out of the pusher's path, and count as stored once written.
  assign bypass      = push && (stored == '0) && !staged && !read_pending && (!head_valid || pop);
  assign ram_write   = push && !bypass;
  assign fetch       = (stored != '0) && !read_pending && (!head_valid || pop);

  // ---------------------------------------------------------------------------
  // Clear after reset
  // ---------------------------------------------------------------------------
  // Every word gets a valid codeword before the scrubber may read it. Pushes
  // during the clear write behind the sweep, or at its address, which then
  // counts as cleared.
  assign clear_write = clearing && !staged;

  always_ff @(posedge clk) begin
    if (reset) begin
      clearing      <= 1'b1;
      clear_address <= '0;
    end else if (clearing && (clear_write || staged_address == clear_address)) begin
      clear_address <= advance(clear_address);
      if (clear_address == ADDR_W'(unsigned'(DEPTH - 1))) begin
        clearing <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      stored        <= '0;
      read_pending  <= 1'b0;
      staged        <= 1'b0;
      head_valid    <= 1'b0;
      head_data     <= '0;
      head_error    <= 1'b0;
      count         <= '0;
    end else begin
      if (ram_write) begin
        write_pointer <= advance(write_pointer);
      end
      if (fetch) begin
        read_pointer <= advance(read_pointer);
      end
      staged       <= ram_write;
      stored       <= stored + COUNT_W'(staged) - COUNT_W'(fetch);
      read_pending <= fetch;

      if (read_pending) begin
        head_valid <= 1'b1;
        head_data  <= ram_data;
        head_error <= ram_uncorrectable;
      end else if (bypass) begin
        head_valid <= 1'b1;
        head_data  <= push_data;
        head_error <= 1'b0;
      end else if (pop) begin
        head_valid <= 1'b0;
      end

      count <= count + COUNT_W'(push) - COUNT_W'(pop && head_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (ram_write) begin
      staged_address <= write_pointer;
      staged_data    <= push_data;
    end
  end

  assign corrected = read_pending && ram_corrected;
  assign error     = read_pending && ram_uncorrectable;

  pmt_ecc_ram #(
      .DATA_W        (WIDTH),
      .DEPTH         (DEPTH),
      .MACRO_MIN_BITS(MACRO_MIN_BITS)
  ) u_ram (
      .clk                (clk),
      .reset              (reset),
      .write_enable       (staged || clear_write),
      .write_address      (staged ? staged_address : clear_address),
      .write_data         (staged ? staged_data : '0),
      .read_enable        (fetch),
      .read_address       (read_pointer),
      .read_data          (ram_data),
      .read_corrected     (ram_corrected),
      .read_uncorrectable (ram_uncorrectable),
      .scrub_tick         (scrub_tick && !clearing),
      .scrub_corrected    (scrub_corrected),
      .scrub_uncorrectable(scrub_uncorrectable)
  );


endmodule
