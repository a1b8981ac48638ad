// =============================================================================
// pmt_nrm_report.sv : normalization counters and error log
// =============================================================================

module pmt_nrm_report
  import pmt_pkg::*;
#(
    localparam int FLAGS = int'(NRM_LOG_LOST)
) (
    input logic clk,
    input logic reset,

    // One summary per spectrum sent
    input  logic              summary_valid,
    input  beam_t             summary_beam,
    input  logic  [FLAGS-1:0] summary_flags,
    output logic              summary_room,

    // Error-log sources
    input logic         stats_ecc_event,
    input beam_t        stats_ecc_beam,
    input logic  [31:0] stats_ecc_info,
    input logic         read_error_event,
    input beam_t        read_error_beam,
    input logic  [31:0] read_error_info,
    input logic         buffer_ecc_event,
    input beam_t        buffer_ecc_beam,
    input logic  [31:0] buffer_ecc_info,

    pmt_count_if.source count,
    pmt_log_if.source   log
);

  localparam int SUMMARY_DEPTH = 2;
  localparam int LOG_DEPTH = 4;
  localparam int LOST_W = 8;

  // ---------------------------------------------------------------------------
  // Summary sequencer
  // ---------------------------------------------------------------------------
  logic              summary_valid_out;
  logic              summary_pop;
  beam_t             head_beam;
  logic  [FLAGS-1:0] head_flags;
  logic              walking;
  beam_t             walk_beam;
  logic  [FLAGS-1:0] walk_flags;
  logic  [FLAGS-1:0] lowest;

  pmt_sync_fifo #(
      .WIDTH(BEAM_W + FLAGS),
      .DEPTH(SUMMARY_DEPTH)
  ) u_summary_fifo (
      .clk      (clk),
      .reset    (reset),
      .in_valid (summary_valid),
      .in_ready (summary_room),
      .in_data  ({summary_beam, summary_flags}),
      .out_valid(summary_valid_out),
      .out_ready(summary_pop),
      .out_data ({head_beam, head_flags}),
      // Room is read from in_ready
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign summary_pop = summary_valid_out && !walking;
  assign lowest = walk_flags & (~walk_flags + 1'b1);

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------
  logic              read_pending;
  beam_t             read_beam;
  logic       [31:0] read_info;
  logic              buffer_pending;
  beam_t             buffer_beam;
  logic       [31:0] buffer_info;
  logic              log_push;
  logic              log_room;
  log_event_t        log_entry;
  logic              push_read;
  logic              push_buffer;
  logic       [ 1:0] lost_now;

  assign push_read   = !stats_ecc_event && read_pending;
  assign push_buffer = !stats_ecc_event && !read_pending && buffer_pending;
  assign log_push    = stats_ecc_event || read_pending || buffer_pending;

  always_comb begin
    log_entry.unit = UNIT_NRM;
    if (stats_ecc_event) begin
      log_entry.code = NRM_LOG_STATISTICS_ECC;
      log_entry.beam = 8'(stats_ecc_beam);
      log_entry.info = stats_ecc_info;
    end else if (read_pending) begin
      log_entry.code = NRM_LOG_READ_ERROR;
      log_entry.beam = 8'(read_beam);
      log_entry.info = read_info;
    end else begin
      log_entry.code = NRM_LOG_BUFFER_ECC;
      log_entry.beam = 8'(buffer_beam);
      log_entry.info = buffer_info;
    end
  end

  // A pending event that is overwritten before it could be pushed is lost
  assign lost_now = 2'(log_push && !log_room) +
                    2'(read_error_event && read_pending && !push_read) +
                    2'(buffer_ecc_event && buffer_pending && !push_buffer);

  always_ff @(posedge clk) begin
    if (reset) begin
      read_pending   <= 1'b0;
      buffer_pending <= 1'b0;
    end else begin
      read_pending   <= read_error_event || (read_pending && !push_read);
      buffer_pending <= buffer_ecc_event || (buffer_pending && !push_buffer);
    end
  end

  always_ff @(posedge clk) begin
    if (read_error_event) begin
      read_beam <= read_error_beam;
      read_info <= read_error_info;
    end
    if (buffer_ecc_event) begin
      buffer_beam <= buffer_ecc_beam;
      buffer_info <= buffer_ecc_info;
    end
  end

  pmt_sync_fifo #(
      .WIDTH($bits(log_event_t)),
      .DEPTH(LOG_DEPTH)
  ) u_log_fifo (
      .clk      (clk),
      .reset    (reset),
      .in_valid (log_push),
      .in_ready (log_room),
      .in_data  (log_entry),
      .out_valid(log.valid),
      .out_ready(log.ready),
      .out_data (log.event_entry),
      // Room is read from in_ready
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Counter increments
  // ---------------------------------------------------------------------------
  logic [LOST_W-1:0] lost_pending;
  logic              lost_issue;
  logic [  LOST_W:0] lost_sum;

  assign lost_issue = !walking && lost_pending != '0;
  assign lost_sum   = {1'b0, lost_pending} + (LOST_W + 1)'(lost_now) - (LOST_W + 1)'(lost_issue);

  always_ff @(posedge clk) begin
    if (reset) begin
      walking       <= 1'b0;
      walk_beam     <= '0;
      walk_flags    <= '0;
      lost_pending  <= '0;
      count.valid   <= 1'b0;
      count.counter <= '0;
      count.beam    <= '0;
    end else begin
      count.valid <= walking || lost_issue;
      if (walking) begin
        count.beam <= walk_beam;
        for (int i = FLAGS - 1; i >= 0; i--) begin
          if (lowest[i]) begin
            count.counter <= COUNTER_ID_W'(i);
          end
        end
      end else begin
        count.beam    <= '0;
        count.counter <= COUNTER_ID_W'(NRM_LOG_LOST);
      end

      if (summary_pop) begin
        walking    <= 1'b1;
        walk_beam  <= head_beam;
        walk_flags <= head_flags;
      end else if (walking) begin
        walk_flags <= walk_flags & ~lowest;
        walking    <= (walk_flags & ~lowest) != '0;
      end

      lost_pending <= lost_sum[LOST_W] ? '1 : lost_sum[LOST_W-1:0];
    end
  end

endmodule
