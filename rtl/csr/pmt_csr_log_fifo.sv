// =============================================================================
// pmt_csr_log_fifo.sv : error-log FIFO in a SECDED RAM
// =============================================================================

module pmt_csr_log_fifo
  import pmt_pkg::*;
#(
    parameter  int DEPTH   = 32,
    localparam int ADDR_W  = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int STAGE   = 2
) (
    input  logic                     clk,
    input  logic                     reset,
    input  logic                     in_valid,
    output logic                     in_ready,
    input  log_event_t               in_data,
    output logic                     out_valid,
    input  logic                     out_ready,
    output log_event_t               out_data,
    output logic       [COUNT_W-1:0] count,
    output logic                     cleared,
    input  logic                     scrub_tick,
    output logic                     scrub_corrected,
    output logic                     scrub_uncorrectable
);

  // ---------------------------------------------------------------------------
  // Clear after reset
  // ---------------------------------------------------------------------------
  logic              clearing;
  logic [ADDR_W-1:0] clear_address;

  always_ff @(posedge clk) begin
    if (reset) begin
      clearing      <= 1'b1;
      clear_address <= '0;
    end else if (clearing) begin
      clear_address <= clear_address + 1'b1;
      if (clear_address == ADDR_W'(DEPTH - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  assign cleared = !clearing;

  // ---------------------------------------------------------------------------
  // Flow through the RAM and the output stage
  // ---------------------------------------------------------------------------
  // The oldest two entries wait in flops, so the head is always readable and
  // a pop never leaves a gap while the RAM read of the next entry is on its
  // way. An entry skips the RAM when the RAM holds nothing older.
  logic                     push;
  logic                     pop;
  logic       [ ADDR_W-1:0] write_pointer;
  logic       [ ADDR_W-1:0] read_pointer;
  logic       [COUNT_W-1:0] stored;
  logic                     reading;
  log_event_t               stage                   [STAGE];
  logic       [        1:0] stage_count;
  logic       [        1:0] stage_kept;
  logic                     bypass;
  logic                     read_go;
  logic                     ram_write;
  log_event_t               ram_read_data;
  logic                     ram_read_corrected;
  logic                     ram_read_uncorrectable;
  logic                     ram_scrub_corrected;
  logic                     ram_scrub_uncorrectable;

  assign in_ready   = !clearing && count != COUNT_W'(DEPTH);
  assign out_valid  = stage_count != '0;
  assign out_data   = stage[0];
  assign push       = in_valid && in_ready;
  assign pop        = out_valid && out_ready;
  assign stage_kept = stage_count - 2'(pop);
  assign bypass     = push && stored == '0 && !reading && stage_kept < 2'(STAGE);
  assign read_go    = stored != '0 && stage_kept + 2'(reading) < 2'(STAGE);
  assign ram_write  = push && !bypass;

  always_ff @(posedge clk) begin
    if (reset) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      stored        <= '0;
      reading       <= 1'b0;
      stage_count   <= '0;
      count         <= '0;
    end else begin
      if (ram_write) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (read_go) begin
        read_pointer <= read_pointer + 1'b1;
      end
      stored      <= stored + COUNT_W'(ram_write) - COUNT_W'(read_go);
      reading     <= read_go;
      stage_count <= stage_kept + 2'(reading || bypass);
      count       <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      stage[0] <= stage[1];
    end
    if (reading || bypass) begin
      stage[stage_kept[0]] <= reading ? ram_read_data : in_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // The RAM is placed on a register-file macro although it is small, to keep
  // the log out of flops.
  pmt_ecc_ram #(
      .DATA_W        ($bits(log_event_t)),
      .DEPTH         (DEPTH),
      .MACRO_MIN_BITS(0)
  ) u_ram (
      .clk                (clk),
      .reset              (reset),
      .write_enable       (clearing || ram_write),
      .write_address      (clearing ? clear_address : write_pointer),
      .write_data         (clearing ? '0 : in_data),
      .read_enable        (read_go),
      .read_address       (read_pointer),
      .read_data          (ram_read_data),
      .read_corrected     (ram_read_corrected),
      .read_uncorrectable (ram_read_uncorrectable),
      .scrub_tick         (scrub_tick),
      .scrub_corrected    (ram_scrub_corrected),
      .scrub_uncorrectable(ram_scrub_uncorrectable)
  );

  // A corrected read needs no write-back, because the word is never read again.
  // A scrub check and a user read never finish in the same cycle.
  assign scrub_corrected     = ram_scrub_corrected;
  assign scrub_uncorrectable = ram_scrub_uncorrectable || ram_read_uncorrectable;

  logic unused_corrected;

  assign unused_corrected = ram_read_corrected;

endmodule
