// =============================================================================
// pmt_sb_events.sv : counter and log event queue of the dedispersion stages
// =============================================================================

module pmt_sb_events #(
    parameter pmt_pkg::unit_id_t UNIT = pmt_pkg::UNIT_SB1,
    parameter int COUNTERS = 9,
    parameter int CODES = 6,
    // Counter ids counted per beam, the others count on beam 0
    parameter logic [COUNTERS-1:0] PER_BEAM = '1,
    // Per-beam ids that can count in every cycle, which keep a count per beam
    parameter logic [COUNTERS-1:0] BEAM_COUNTS = '0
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

  // 16 bits hold the invalid beats of over ten beam-blocks, so a count fills
  // only after a long stretch in which the counters together count more than
  // once per cycle. A run holds the few increments of a slow counter.
  localparam int PENDING_W = 16;
  localparam int RUN_W = 6;
  localparam int COUNTER_INDEX_W = (COUNTERS > 1) ? $clog2(COUNTERS) : 1;
  localparam int CODE_INDEX_W = (CODES > 1) ? $clog2(CODES) : 1;

  // ---------------------------------------------------------------------------
  // Pending increments
  // ---------------------------------------------------------------------------
  logic  [COUNTERS-1:0] waiting;
  beam_t                waiting_beam[COUNTERS];
  logic  [COUNTERS-1:0] drain;
  logic  [COUNTERS-1:0] lost;

  for (genvar id = 0; id < COUNTERS; id++) begin : g_counter
    if (BEAM_COUNTS[id]) begin : g_beams
      // One count per beam, the lowest waiting beam drained first
      logic  [PENDING_W-1:0] beam_count   [NUM_BEAMS];
      logic  [NUM_BEAMS-1:0] beam_waiting;
      logic  [NUM_BEAMS-1:0] beam_lost;
      beam_t                 first_beam;

      always_comb begin
        first_beam = '0;
        for (int b = NUM_BEAMS - 1; b >= 0; b--) begin
          if (beam_waiting[b]) begin
            first_beam = beam_t'(b);
          end
        end
      end

      assign waiting[id]      = beam_waiting != '0;
      assign waiting_beam[id] = first_beam;
      assign lost[id]         = beam_lost != '0;

      for (genvar b = 0; b < NUM_BEAMS; b++) begin : g_beam
        logic pulse;
        logic take;
        logic add;

        assign beam_waiting[b] = beam_count[b] != '0;
        assign pulse = count_pulse[id] && count_beam[id] == beam_t'(b);
        assign take = drain[id] && first_beam == beam_t'(b);
        assign add = pulse && (beam_count[b] != '1 || take);
        assign beam_lost[b] = pulse && !add;

        always_ff @(posedge clk) begin
          if (reset) begin
            beam_count[b] <= '0;
          end else if (add && !take) begin
            beam_count[b] <= beam_count[b] + 1'b1;
          end else if (take && !add) begin
            beam_count[b] <= beam_count[b] - 1'b1;
          end
        end
      end
    end else if (PER_BEAM[id]) begin : g_runs
      // Runs of one beam, oldest first. These ids count at most once per tile,
      // trial group or beam-block, so a third beam never meets two waiting runs.
      logic  [RUN_W-1:0] head_count;
      logic  [RUN_W-1:0] head_left;
      beam_t             head_beam;
      beam_t             tail_beam;
      logic  [RUN_W-1:0] tail_count;
      logic  [RUN_W-1:0] next_head_count;
      beam_t             next_head_beam;
      beam_t             next_tail_beam;
      logic  [RUN_W-1:0] next_tail_count;
      logic              promote;
      logic              increment_lost;

      assign head_left        = head_count - RUN_W'(drain[id]);
      assign waiting[id]      = head_count != '0;
      assign waiting_beam[id] = head_beam;
      assign lost[id]         = increment_lost;

      always_comb begin
        // Drain first: an emptied head takes over the tail run
        promote         = head_left == '0 && tail_count != '0;
        next_head_beam  = promote ? tail_beam : head_beam;
        next_head_count = promote ? tail_count : head_left;
        next_tail_beam  = tail_beam;
        next_tail_count = promote ? '0 : tail_count;
        increment_lost  = 1'b0;

        // Then the increment joins the newest run or starts one
        if (count_pulse[id]) begin
          if (next_tail_count != '0) begin
            if (count_beam[id] == next_tail_beam && next_tail_count != '1) begin
              next_tail_count = next_tail_count + 1'b1;
            end else begin
              increment_lost = 1'b1;
            end
          end else if (next_head_count == '0) begin
            next_head_beam  = count_beam[id];
            next_head_count = RUN_W'(1);
          end else if (count_beam[id] == next_head_beam && next_head_count != '1) begin
            next_head_count = next_head_count + 1'b1;
          end else begin
            next_tail_beam  = count_beam[id];
            next_tail_count = RUN_W'(1);
          end
        end
      end

      always_ff @(posedge clk) begin
        if (reset) begin
          head_count <= '0;
          head_beam  <= '0;
          tail_count <= '0;
          tail_beam  <= '0;
        end else begin
          head_count <= next_head_count;
          head_beam  <= next_head_beam;
          tail_count <= next_tail_count;
          tail_beam  <= next_tail_beam;
        end
      end
    end else begin : g_shared
      logic [PENDING_W-1:0] head_count;
      logic [PENDING_W-1:0] head_left;

      assign head_left        = head_count - PENDING_W'(drain[id]);
      assign waiting[id]      = head_count != '0;
      assign waiting_beam[id] = '0;
      assign lost[id]         = count_pulse[id] && head_left == '1;

      always_ff @(posedge clk) begin
        if (reset) begin
          head_count <= '0;
        end else begin
          head_count <= head_left + PENDING_W'(count_pulse[id] && head_left != '1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Count port, one increment per cycle in round-robin order of the ids
  // ---------------------------------------------------------------------------
  logic                        count_valid;
  logic                        log_valid;
  logic  [COUNTER_INDEX_W-1:0] drain_index;
  beam_t                       drain_beam;

  pmt_rr_arb #(
      .N(COUNTERS)
  ) u_drain (
      .clk    (clk),
      .reset  (reset),
      .request(waiting),
      .accept (1'b1),
      .grant  (drain)
  );

  always_comb begin
    drain_index = '0;
    drain_beam  = '0;
    for (int id = 0; id < COUNTERS; id++) begin
      if (drain[id]) begin
        drain_index = drain_index | COUNTER_INDEX_W'(id);
        drain_beam  = drain_beam | waiting_beam[id];
      end
    end
  end

  assign count.valid = !reset_held && count_valid;
  assign log.valid   = !reset_held && log_valid;

  always_ff @(posedge clk) begin
    if (reset) begin
      count_valid   <= 1'b0;
      count.counter <= '0;
      count.beam    <= '0;
    end else begin
      count_valid   <= waiting != '0;
      count.counter <= COUNTER_ID_W'(drain_index);
      count.beam    <= drain_beam;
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
