// =============================================================================
// pmt_rob_events.sv : counter increments and log events of the reorder window
// =============================================================================

module pmt_rob_events
  import pmt_pkg::*;
#(
    localparam int COUNT_W = $clog2(POOL_BUFFERS + 1)
) (
    input  logic                                  clk,
    input  logic                                  reset,
    // Buffer returns and queue errors
    input  logic                                  free_reject,
    input  buffer_t                               free_buffer,
    input  logic                                  queue_discard,
    input  logic                                  tag_head_error,
    input  beam_t                                 tag_beam,
    output logic                                  discard_ready,
    input  logic                                  repair,
    input  logic               [     COUNT_W-1:0] repair_buffers,
    // Packet decisions
    input  logic                                  decide_valid,
    input  logic               [COUNTER_ID_W-1:0] decide_counter,
    input  beam_t                                 decide_beam,
    input  logic                                  decide_log_valid,
    input  logic               [             7:0] decide_log_code,
    input  logic               [            31:0] decide_log_info,
    input  logic                                  resync_fire,
    // Lost beams
    input  logic                                  lost_valid,
    input  beam_t                                 lost_beam,
    input  seq_t                                  lost_head,
    output logic                                  lost_ready,
    // Flagged slots
    input  logic                                  flagged_valid,
    input  beam_t                                 flagged_beam,
    output logic                                  flagged_taken,
           pmt_count_if.source                    count,
           pmt_log_if.source                      log
);

  localparam logic [COUNTER_ID_W-1:0] COUNT_SLOT_FLAGGED = 8'd8;
  localparam logic [COUNTER_ID_W-1:0] COUNT_BEAM_LOST = 8'd9;
  localparam logic [COUNTER_ID_W-1:0] COUNT_STREAM_RESYNC = 8'd10;
  localparam logic [COUNTER_ID_W-1:0] COUNT_FREE_ERROR = 8'd11;
  localparam logic [COUNTER_ID_W-1:0] COUNT_LOG_DROPPED = 8'd12;
  localparam logic [COUNTER_ID_W-1:0] COUNT_QUEUE_ERROR = 8'd13;
  localparam logic [7:0] LOG_BEAM_LOST = 8'd1;
  localparam logic [7:0] LOG_FREE_ERROR = 8'd4;
  localparam logic [7:0] LOG_QUEUE_ERROR = 8'd6;
  localparam logic [7:0] LOG_BUFFER_RECOVERED = 8'd7;
  localparam int QUEUE_ERROR_COPY = 1;
  localparam int QUEUE_ERROR_BOTH = 2;
  localparam int BACKLOG_W = 16;

  // ---------------------------------------------------------------------------
  // Queue errors and repairs
  // ---------------------------------------------------------------------------
  // A drop waits until the count and log of the previous drop and repair are out
  localparam int COUNT_SOURCES = 9;

  logic  [COUNT_SOURCES-1:0] count_grant;
  logic                      queue_count_pending;
  logic                      queue_log_pending;
  beam_t                     queue_drop_beam;
  logic                      queue_drop_known;
  logic                      recover_log_pending;
  logic  [      COUNT_W-1:0] recovered_buffers;

  assign discard_ready = !queue_count_pending && !queue_log_pending && !recover_log_pending;

  // ---------------------------------------------------------------------------
  // Log events
  // ---------------------------------------------------------------------------
  // A return error cannot wait and is dropped when the FIFO is full. Queue
  // errors, repairs and decisions wait for room. A loss is dropped when the
  // FIFO is full, so a stalled log never holds back a declaration. Every drop
  // is counted in LOG_DROPPED.
  logic       [             2:0] log_fill;
  logic                          log_in_valid;
  logic                          log_in_ready;
  log_event_t                    log_in;
  logic                          decide_log_pending;
  log_event_t                    decide_log_event;
  logic                          queue_log_take;
  logic                          recover_log_take;
  logic                          decide_log_take;
  logic                          lost_take;
  logic                          waiting_log;
  logic                          decide_drop_pending;
  beam_t                         decide_drop_beam;
  logic                          lost_drop_pending;
  beam_t                         lost_drop_beam;
  logic       [   BACKLOG_W-1:0] free_error_backlog;
  logic       [   BACKLOG_W-1:0] free_drop_backlog;
  logic                          decide_pending;
  logic       [COUNTER_ID_W-1:0] decide_pending_counter;
  beam_t                         decide_pending_beam;
  logic                          resync_pending;
  beam_t                         resync_pending_beam;
  logic                          lost_pending;
  beam_t                         lost_pending_beam;

  assign waiting_log = queue_log_pending || recover_log_pending || decide_log_pending;
  assign queue_log_take = queue_log_pending && log_in_ready && !free_reject;
  assign recover_log_take = recover_log_pending && log_in_ready && !free_reject && !queue_log_pending;
  assign decide_log_take = decide_log_pending && log_in_ready && !free_reject && !queue_log_pending
      && !recover_log_pending;
  assign lost_take = lost_valid && !lost_pending && !lost_drop_pending && !free_reject
      && (!log_in_ready || !waiting_log);
  assign lost_ready = lost_take;

  always_comb begin
    log_in_valid = 1'b1;
    log_in       = '{unit: UNIT_ROB, code: LOG_FREE_ERROR, beam: 8'd0, info: 32'(free_buffer)};
    if (free_reject) begin
      log_in_valid = 1'b1;
    end else if (queue_log_take) begin
      log_in = '{
          unit: UNIT_ROB,
          code: LOG_QUEUE_ERROR,
          beam: 8'(queue_drop_beam),
          info: queue_drop_known ? 32'(QUEUE_ERROR_COPY) : 32'(QUEUE_ERROR_BOTH)
      };
    end else if (recover_log_take) begin
      log_in = '{
          unit: UNIT_ROB,
          code: LOG_BUFFER_RECOVERED,
          beam: 8'd0,
          info: 32'(recovered_buffers)
      };
    end else if (decide_log_take) begin
      log_in = decide_log_event;
    end else if (lost_take) begin
      log_in = '{unit: UNIT_ROB, code: LOG_BEAM_LOST, beam: 8'(lost_beam), info: lost_head};
    end else begin
      log_in_valid = 1'b0;
    end
  end

  // The decision register keeps the older event, and a newer one is dropped
  always_ff @(posedge clk) begin
    if (reset) begin
      decide_log_pending  <= 1'b0;
      decide_log_event    <= '0;
      decide_drop_pending <= 1'b0;
      decide_drop_beam    <= '0;
      lost_drop_pending   <= 1'b0;
      lost_drop_beam      <= '0;
    end else begin
      if (decide_log_take) begin
        decide_log_pending <= 1'b0;
      end
      if (count_grant[0]) begin
        decide_drop_pending <= 1'b0;
      end
      if (decide_log_valid) begin
        if (decide_log_pending && !decide_log_take) begin
          decide_drop_pending <= 1'b1;
          decide_drop_beam    <= decide_beam;
        end else begin
          decide_log_pending <= 1'b1;
          decide_log_event <= '{
              unit: UNIT_ROB,
              code: decide_log_code,
              beam: 8'(decide_beam),
              info: decide_log_info
          };
        end
      end

      if (count_grant[1]) begin
        lost_drop_pending <= 1'b0;
      end
      if (lost_take && !log_in_ready) begin
        lost_drop_pending <= 1'b1;
        lost_drop_beam    <= lost_beam;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      queue_count_pending <= 1'b0;
      queue_log_pending   <= 1'b0;
      queue_drop_beam     <= '0;
      queue_drop_known    <= 1'b0;
      recover_log_pending <= 1'b0;
      recovered_buffers   <= '0;
    end else begin
      if (count_grant[5]) begin
        queue_count_pending <= 1'b0;
      end
      if (queue_log_take) begin
        queue_log_pending <= 1'b0;
      end
      if (queue_discard) begin
        queue_count_pending <= 1'b1;
        queue_log_pending   <= 1'b1;
        queue_drop_beam     <= tag_head_error ? '0 : tag_beam;
        queue_drop_known    <= !tag_head_error;
      end
      if (recover_log_take) begin
        recover_log_pending <= 1'b0;
      end
      if (repair) begin
        recover_log_pending <= 1'b1;
        recovered_buffers   <= repair_buffers;
      end
    end
  end

  pmt_sync_fifo #(
      .WIDTH($bits(log_event_t)),
      .DEPTH(4)
  ) u_log_fifo (
      .clk      (clk),
      .reset    (reset),
      .in_valid (log_in_valid),
      .in_ready (log_in_ready),
      .in_data  (log_in),
      .out_valid(log.valid),
      .out_ready(log.ready),
      .out_data (log.event_entry),
      .count    (log_fill)
  );

  // ---------------------------------------------------------------------------
  // Counter increments, one per cycle, by fixed priority
  // ---------------------------------------------------------------------------
  // Sources that can repeat before their grant keep a backlog count, and the
  // others are single events spaced wider than their wait
  always_comb begin
    logic [COUNT_SOURCES-1:0] request;
    request = {
      flagged_valid,
      free_drop_backlog != '0,
      free_error_backlog != '0,
      queue_count_pending,
      lost_pending,
      resync_pending,
      decide_pending,
      lost_drop_pending,
      decide_drop_pending
    };
    count_grant = request & ~(request - 1'b1);
  end

  assign flagged_taken = count_grant[8];

  always_ff @(posedge clk) begin
    if (reset) begin
      free_error_backlog     <= '0;
      free_drop_backlog      <= '0;
      decide_pending         <= 1'b0;
      decide_pending_counter <= '0;
      decide_pending_beam    <= '0;
      resync_pending         <= 1'b0;
      resync_pending_beam    <= '0;
      lost_pending           <= 1'b0;
      lost_pending_beam      <= '0;
      count.valid            <= 1'b0;
      count.counter          <= '0;
      count.beam             <= '0;
    end else begin
      count.valid <= |count_grant;
      case (1'b1)
        count_grant[0]: begin
          count.counter <= COUNT_LOG_DROPPED;
          count.beam    <= decide_drop_beam;
        end
        count_grant[1]: begin
          count.counter <= COUNT_LOG_DROPPED;
          count.beam    <= lost_drop_beam;
        end
        count_grant[2]: begin
          count.counter <= decide_pending_counter;
          count.beam    <= decide_pending_beam;
        end
        count_grant[3]: begin
          count.counter <= COUNT_STREAM_RESYNC;
          count.beam    <= resync_pending_beam;
        end
        count_grant[4]: begin
          count.counter <= COUNT_BEAM_LOST;
          count.beam    <= lost_pending_beam;
        end
        count_grant[5]: begin
          count.counter <= COUNT_QUEUE_ERROR;
          count.beam    <= queue_drop_beam;
        end
        count_grant[6]: begin
          count.counter <= COUNT_FREE_ERROR;
          count.beam    <= '0;
        end
        count_grant[7]: begin
          count.counter <= COUNT_LOG_DROPPED;
          count.beam    <= '0;
        end
        count_grant[8]: begin
          count.counter <= COUNT_SLOT_FLAGGED;
          count.beam    <= flagged_beam;
        end
        default: begin
        end
      endcase

      free_error_backlog <= free_error_backlog + BACKLOG_W'(free_reject)
          - BACKLOG_W'(count_grant[6]);
      free_drop_backlog <= free_drop_backlog + BACKLOG_W'(free_reject && !log_in_ready)
          - BACKLOG_W'(count_grant[7]);

      if (count_grant[2]) begin
        decide_pending <= 1'b0;
      end
      if (decide_valid) begin
        decide_pending         <= 1'b1;
        decide_pending_counter <= decide_counter;
        decide_pending_beam    <= decide_beam;
      end
      if (count_grant[3]) begin
        resync_pending <= 1'b0;
      end
      if (resync_fire) begin
        resync_pending      <= 1'b1;
        resync_pending_beam <= decide_beam;
      end
      if (count_grant[4]) begin
        lost_pending <= 1'b0;
      end
      if (lost_take) begin
        lost_pending      <= 1'b1;
        lost_pending_beam <= lost_beam;
      end
    end
  end

endmodule
