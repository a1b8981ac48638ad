// =============================================================================
// pmt_sb_events.sv : counter and log event queue of the dedispersion stages
// =============================================================================

module pmt_sb_events #(
    parameter pmt_pkg::unit_id_t UNIT = pmt_pkg::UNIT_SB1,
    parameter int COUNTERS = 9,
    parameter int CODES = 6
) (
    input logic clk,
    input logic reset,

    // Counter events, one pulse per id and cycle
    input logic           [COUNTERS-1:0] count_pulse,
    input pmt_pkg::beam_t                count_beam [COUNTERS],

    // Log events, code c + 1 on bit c
    input logic           [CODES-1:0] log_pulse,
    input pmt_pkg::beam_t             log_beam [CODES],
    input logic           [     31:0] log_info [CODES],

    pmt_count_if.source count,
    pmt_log_if.source   log
);
  import pmt_pkg::*;

  // Ports closed by reset follow it one cycle later from this flop, so that
  // no output depends on the reset input through logic
  logic reset_held;

  always_ff @(posedge clk) begin
    reset_held <= reset;
  end

  localparam int PENDING_W = 4;
  localparam int COUNTER_INDEX_W = (COUNTERS > 1) ? $clog2(COUNTERS) : 1;
  localparam int CODE_INDEX_W = (CODES > 1) ? $clog2(CODES) : 1;

  // ---------------------------------------------------------------------------
  // Counter increments
  // ---------------------------------------------------------------------------
  // Each id keeps a small pending count, so a burst of one id is not lost while
  // another id drains. The beam of the newest event is the one reported.
  logic  [      PENDING_W-1:0] pending     [COUNTERS];
  beam_t                       pending_beam[COUNTERS];
  logic  [       COUNTERS-1:0] pending_any;
  logic  [       COUNTERS-1:0] drain;
  logic                        drain_valid;
  logic  [COUNTER_INDEX_W-1:0] drain_index;

  always_comb begin
    drain       = '0;
    drain_valid = 1'b0;
    drain_index = '0;
    for (int id = 0; id < COUNTERS; id++) begin
      pending_any[id] = pending[id] != '0;
      if (pending_any[id] && !drain_valid) begin
        drain[id]   = 1'b1;
        drain_valid = 1'b1;
        drain_index = COUNTER_INDEX_W'(id);
      end
    end
  end

  logic count_valid;
  logic log_valid;

  assign count.valid = !reset_held && count_valid;
  assign log.valid   = !reset_held && log_valid;

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int id = 0; id < COUNTERS; id++) begin
        pending[id]      <= '0;
        pending_beam[id] <= '0;
      end
      count_valid   <= 1'b0;
      count.counter <= '0;
      count.beam    <= '0;
    end else begin
      for (int id = 0; id < COUNTERS; id++) begin
        if (count_pulse[id] && !drain[id] && pending[id] != '1) begin
          pending[id] <= pending[id] + 1'b1;
        end else if (!count_pulse[id] && drain[id]) begin
          pending[id] <= pending[id] - 1'b1;
        end
        if (count_pulse[id]) begin
          pending_beam[id] <= count_beam[id];
        end
      end
      count_valid   <= drain_valid;
      count.counter <= COUNTER_ID_W'(drain_index);
      count.beam    <= pending_beam[drain_index];
    end
  end

  // ---------------------------------------------------------------------------
  // Log events
  // ---------------------------------------------------------------------------
  // One event per code can wait. A second event of a waiting code is dropped,
  // because the log only has to show that the fault happened.
  logic  [       CODES-1:0] log_pending;
  beam_t                    log_pending_beam[CODES];
  logic  [            31:0] log_pending_info[CODES];
  logic  [CODE_INDEX_W-1:0] log_index;
  logic                     log_select;
  logic                     log_take;

  always_comb begin
    log_select = 1'b0;
    log_index  = '0;
    for (int code = 0; code < CODES; code++) begin
      if (log_pending[code] && !log_select) begin
        log_select = 1'b1;
        log_index  = CODE_INDEX_W'(code);
      end
    end
  end

  assign log_take = log_select && (!log_valid || log.ready);

  always_ff @(posedge clk) begin
    if (reset) begin
      log_pending     <= '0;
      log_valid       <= 1'b0;
      log.event_entry <= '0;
      for (int code = 0; code < CODES; code++) begin
        log_pending_beam[code] <= '0;
        log_pending_info[code] <= '0;
      end
    end else begin
      for (int code = 0; code < CODES; code++) begin
        if (log_take && log_index == CODE_INDEX_W'(code)) begin
          log_pending[code] <= 1'b0;
        end
        if (log_pulse[code] && !log_pending[code]) begin
          log_pending[code]      <= 1'b1;
          log_pending_beam[code] <= log_beam[code];
          log_pending_info[code] <= log_info[code];
        end
      end
      if (log_take) begin
        log_valid            <= 1'b1;
        log.event_entry.unit <= UNIT;
        log.event_entry.code <= 8'(log_index) + 8'd1;
        log.event_entry.beam <= 8'(log_pending_beam[log_index]);
        log.event_entry.info <= log_pending_info[log_index];
      end else if (log.ready) begin
        log_valid <= 1'b0;
      end
    end
  end

endmodule
