// =============================================================================
// pmt_csr_log.sv : error-log arbitration, FIFO and overflow count
// =============================================================================

module pmt_csr_log
  import pmt_pkg::*;
  import pmt_csr_map_pkg::*;
#(
    localparam int UNIT_PORTS  = COUNTER_UNITS - 1,
    localparam int OWN_KINDS   = 6,
    localparam int LOG_DEPTH   = 32,
    localparam int LOG_COUNT_W = $clog2(LOG_DEPTH + 1)
) (
    input  logic                         clk,
    input  logic                         reset,
    input  logic                         log_valid          [UNIT_PORTS],
    input  log_event_t                   log_entry          [UNIT_PORTS],
    output logic                         log_ready          [UNIT_PORTS],
    input  logic                         own_event          [ OWN_KINDS],
    input  logic       [           31:0] own_info           [ OWN_KINDS],
    input  logic                         pop,
    output logic                         head_valid,
    output log_event_t                   head,
    output logic       [LOG_COUNT_W-1:0] count,
    output logic                         pushed,
    output logic                         dropped,
    input  logic       [            1:0] unit_dropped,
    input  logic                         overflow_clear,
    output logic       [           31:0] overflow_count,
    input  logic                         scrub_tick,
    output logic                         scrub_corrected,
    output logic                         scrub_uncorrectable
);

  // Reset one cycle late, which drops an entry taken in the first cycle of
  // reset without the reset input reaching an output through logic
  logic reset_held;

  always_ff @(posedge clk) begin
    reset_held <= reset;
  end

  // ---------------------------------------------------------------------------
  // Own events, merged per kind while waiting
  // ---------------------------------------------------------------------------
  localparam logic [7:0] OWN_CODE[OWN_KINDS] = '{
      PMT_CSR_LOG_WRITE_REJECTED[7:0],
      PMT_CSR_LOG_COMMIT_REJECTED[7:0],
      PMT_CSR_LOG_TABLE_LOAD_ERROR[7:0],
      PMT_CSR_LOG_TABLE_LOAD_ERROR[7:0],
      PMT_CSR_LOG_ECC_UNCORRECTABLE[7:0],
      PMT_CSR_LOG_COUNTER_RESTARTED[7:0]
  };
  // Kind 4 carries a port mask that accumulates while the entry waits
  localparam int MASK_KIND = 4;

  logic                       own_pending [OWN_KINDS];
  logic       [         31:0] own_held    [OWN_KINDS];
  logic       [OWN_KINDS-1:0] own_first;
  logic                       own_request;
  log_event_t                 own_entry;
  logic                       own_served;

  always_comb begin
    own_first   = '0;
    own_request = 1'b0;
    own_entry   = '{unit: UNIT_CSR, code: 8'h00, beam: 8'h00, info: 32'h0};
    for (int kind = OWN_KINDS - 1; kind >= 0; kind--) begin
      if (own_pending[kind]) begin
        own_first = '0;
        own_first[kind] = 1'b1;
        own_request = 1'b1;
        own_entry.code = OWN_CODE[kind];
        own_entry.info = own_held[kind];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int kind = 0; kind < OWN_KINDS; kind++) begin
      if (reset) begin
        own_pending[kind] <= 1'b0;
        own_held[kind]    <= '0;
      end else begin
        logic taken;
        taken = own_served && own_first[kind];
        if (own_event[kind]) begin
          own_pending[kind] <= 1'b1;
          if (!own_pending[kind] || taken) begin
            own_held[kind] <= own_info[kind];
          end else if (kind == MASK_KIND) begin
            own_held[kind] <= own_held[kind] | own_info[kind];
          end
        end else if (taken) begin
          own_pending[kind] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Arbitration between the units and the register block
  // ---------------------------------------------------------------------------
  localparam int SOURCES = UNIT_PORTS + 1;

  logic       [SOURCES-1:0] request;
  logic       [SOURCES-1:0] grant;
  log_event_t               chosen;
  logic                     fifo_ready;

  // Unit ports enter through one register each. Ready is the inverse of a
  // busy flop and valid reaches that flop through one gate, so neither crosses
  // the unit boundary through logic. An entry taken shows one cycle later as
  // busy rising. The entry register loads while not busy, because abc maps
  // that polarity of the load enable onto one gate in front of each bit.
  logic                     port_busy  [UNIT_PORTS];
  logic                     busy_before[UNIT_PORTS];
  logic                     held_valid [UNIT_PORTS];
  logic                     held_stored[UNIT_PORTS];
  log_event_t               held_entry [UNIT_PORTS];

  always_ff @(posedge clk) begin
    for (int port = 0; port < UNIT_PORTS; port++) begin
      busy_before[port] <= port_busy[port];
      if (reset || (held_valid[port] && !grant[port])) begin
        port_busy[port] <= 1'b1;
      end else begin
        port_busy[port] <= log_valid[port] && !port_busy[port];
      end
      if (reset) begin
        held_stored[port] <= 1'b0;
      end else begin
        held_stored[port] <= held_valid[port] && !grant[port];
      end
      if (!port_busy[port]) begin
        held_entry[port] <= log_entry[port];
      end
    end
  end

  // Nothing is served while the FIFO RAM is cleared after reset, so entries
  // wait instead of being dropped
  logic fifo_cleared;

  always_comb begin
    for (int port = 0; port < UNIT_PORTS; port++) begin
      log_ready[port] = !port_busy[port];
      held_valid[port] = (!busy_before[port] && port_busy[port] && !reset_held) || held_stored[port];
      request[port] = held_valid[port] && fifo_cleared;
    end
    request[UNIT_PORTS] = own_request && fifo_cleared && !reset;
  end

  pmt_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk    (clk),
      .reset  (reset),
      .request(request),
      .accept (1'b1),
      .grant  (grant)
  );

  always_comb begin
    chosen = own_entry;
    for (int port = 0; port < UNIT_PORTS; port++) begin
      if (grant[port]) begin
        chosen = held_entry[port];
      end
    end
  end

  // Entries that a unit dropped before its log port count as overflow too
  logic [2:0] dropped_count;

  assign own_served    = grant[UNIT_PORTS];
  assign pushed        = (grant != '0) && fifo_ready;
  assign dropped       = ((grant != '0) && !fifo_ready) || unit_dropped != '0;
  assign dropped_count = 3'((grant != '0) && !fifo_ready) + 3'(unit_dropped);

  // ---------------------------------------------------------------------------
  // Log FIFO
  // ---------------------------------------------------------------------------
  pmt_csr_log_fifo #(
      .DEPTH(LOG_DEPTH)
  ) u_fifo (
      .clk                (clk),
      .reset              (reset),
      .in_valid           (grant != '0),
      .in_ready           (fifo_ready),
      .in_data            (chosen),
      .out_valid          (head_valid),
      .out_ready          (pop),
      .out_data           (head),
      .count              (count),
      .cleared            (fifo_cleared),
      .scrub_tick         (scrub_tick),
      .scrub_corrected    (scrub_corrected),
      .scrub_uncorrectable(scrub_uncorrectable)
  );

  always_ff @(posedge clk) begin
    if (reset) begin
      overflow_count <= '0;
    end else if (overflow_clear) begin
      overflow_count <= 32'(dropped_count);
    end else begin
      logic [32:0] sum;
      sum = 33'(overflow_count) + 33'(dropped_count);
      overflow_count <= sum[32] ? 32'hFFFF_FFFF : sum[31:0];
    end
  end

endmodule
