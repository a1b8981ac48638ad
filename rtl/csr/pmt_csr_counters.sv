// =============================================================================
// pmt_csr_counters.sv : counter banks of every unit and read access
// =============================================================================

module pmt_csr_counters
  import pmt_pkg::*;
  import pmt_csr_map_pkg::*;
#(
    localparam int UNIT_PORTS = COUNTER_UNITS - 1,
    localparam int CSR_EVENTS = 22
) (
    input  logic                               clk,
    input  logic                               reset,
    input  logic                               count_valid              [UNIT_PORTS],
    input  logic         [   COUNTER_ID_W-1:0] count_counter            [UNIT_PORTS],
    input  beam_t                              count_beam               [UNIT_PORTS],
    input  scrub_count_t                       csr_event                [CSR_EVENTS],
    input  logic                               read_request,
    input  logic         [                3:0] read_unit,
    input  logic         [LOCAL_COUNTER_W-1:0] read_local,
    input  beam_t                              read_beam,
    output logic                               read_done,
    output logic         [               31:0] read_value,
    output logic                               read_error,
    input  logic                               scrub_tick,
    output logic         [                3:0] scrub_corrected_count,
    output logic         [                3:0] scrub_uncorrectable_count,
    output logic                               ready,
    output logic         [               31:0] lost_count,
    output logic         [                3:0] restarted_count,
    output logic         [               31:0] restarted_index
);

  // ---------------------------------------------------------------------------
  // Register block's own events
  // ---------------------------------------------------------------------------
  // Events are gathered per id and enter the bank one per cycle, so several
  // events in one cycle are never lost.
  localparam logic [COUNTER_ID_W-1:0] ID_LIMIT = COUNTER_ID_W'(unsigned'(COUNTERS_PER_UNIT));

  logic [                7:0] pending         [CSR_EVENTS];
  logic [     CSR_EVENTS-1:0] pending_request;
  logic [     CSR_EVENTS-1:0] pending_grant;
  logic [LOCAL_COUNTER_W-1:0] own_counter;

  // The grant is one-hot, so its index is an OR of masked ids rather than a
  // priority chain
  always_comb begin
    own_counter = '0;
    for (int id = 0; id < CSR_EVENTS; id++) begin
      pending_request[id] = pending[id] != 8'd0;
      own_counter |= pending_grant[id] ? LOCAL_COUNTER_W'(unsigned'(id)) : '0;
    end
  end

  pmt_rr_arb #(
      .N(CSR_EVENTS)
  ) u_own_arb (
      .clk    (clk),
      .reset  (reset),
      .request(pending_request),
      .accept (1'b1),
      .grant  (pending_grant)
  );

  always_ff @(posedge clk) begin
    for (int id = 0; id < CSR_EVENTS; id++) begin
      if (reset) begin
        pending[id] <= 8'd0;
      end else begin
        logic [8:0] sum;
        sum = 9'(pending[id]) + 9'(csr_event[id]) - 9'(pending_grant[id]);
        pending[id] <= sum[8] ? 8'hFF : sum[7:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  logic                   bank_increment          [COUNTER_UNITS];
  logic [BANK_ADDR_W-1:0] bank_increment_addr     [COUNTER_UNITS];
  logic                   bank_read_request       [COUNTER_UNITS];
  logic                   bank_read_accept        [COUNTER_UNITS];
  logic                   bank_read_done          [COUNTER_UNITS];
  logic [           31:0] bank_read_value         [COUNTER_UNITS];
  logic                   bank_read_error         [COUNTER_UNITS];
  logic                   bank_scrub_corrected    [COUNTER_UNITS];
  logic                   bank_scrub_uncorrectable[COUNTER_UNITS];
  logic                   bank_ready              [COUNTER_UNITS];
  logic                   bank_lost               [COUNTER_UNITS];
  logic                   bank_restarted          [COUNTER_UNITS];
  logic [BANK_ADDR_W-1:0] bank_restarted_addr     [COUNTER_UNITS];
  logic [BANK_ADDR_W-1:0] read_address;
  logic                   read_waiting;

  assign read_address = {read_local, read_beam};

  // Unit count ports are registered here, so that no unit output reaches a
  // bank through logic in both units
  logic                     port_valid  [UNIT_PORTS];
  logic  [COUNTER_ID_W-1:0] port_counter[UNIT_PORTS];
  beam_t                    port_beam   [UNIT_PORTS];

  always_ff @(posedge clk) begin
    for (int port = 0; port < UNIT_PORTS; port++) begin
      if (reset) begin
        port_valid[port] <= 1'b0;
      end else begin
        port_valid[port] <= count_valid[port];
      end
      port_counter[port] <= count_counter[port];
      port_beam[port]    <= count_beam[port];
    end
  end

  // Ids above the bank's range are ignored here and flagged by the checker
  for (genvar unit = 0; unit < COUNTER_UNITS; unit++) begin : g_bank
    if (unit < UNIT_PORTS) begin : g_port
      assign bank_increment[unit] = port_valid[unit] && port_counter[unit] < ID_LIMIT;
      assign bank_increment_addr[unit] = {port_counter[unit][LOCAL_COUNTER_W-1:0], port_beam[unit]};
    end else begin : g_own
      assign bank_increment[unit] = pending_request != '0;
      assign bank_increment_addr[unit] = {own_counter, beam_t'(0)};
    end

    assign bank_read_request[unit] = read_request && !read_waiting && read_unit == 4'(unsigned'(unit + 1));

    pmt_csr_counter_bank u_bank (
        .clk                (clk),
        .reset              (reset),
        .increment_valid    (bank_increment[unit]),
        .increment_address  (bank_increment_addr[unit]),
        .read_request       (bank_read_request[unit]),
        .read_address       (read_address),
        .read_accept        (bank_read_accept[unit]),
        .read_done          (bank_read_done[unit]),
        .read_value         (bank_read_value[unit]),
        .read_error         (bank_read_error[unit]),
        .scrub_tick         (scrub_tick),
        .scrub_corrected    (bank_scrub_corrected[unit]),
        .scrub_uncorrectable(bank_scrub_uncorrectable[unit]),
        .ready              (bank_ready[unit]),
        .lost               (bank_lost[unit]),
        .restarted          (bank_restarted[unit]),
        .restarted_address  (bank_restarted_addr[unit])
    );
  end

  // ---------------------------------------------------------------------------
  // Read access
  // ---------------------------------------------------------------------------
  // The request stays high until done; the accepted bank answers two cycles later.
  always_ff @(posedge clk) begin
    if (reset) begin
      read_waiting <= 1'b0;
    end else begin
      for (int unit = 0; unit < COUNTER_UNITS; unit++) begin
        if (bank_read_accept[unit]) begin
          read_waiting <= 1'b1;
        end
      end
      if (read_done) begin
        read_waiting <= 1'b0;
      end
    end
  end

  always_comb begin
    read_done  = 1'b0;
    read_value = '0;
    read_error = 1'b0;
    for (int unit = 0; unit < COUNTER_UNITS; unit++) begin
      if (bank_read_done[unit]) begin
        read_done  = 1'b1;
        read_value = bank_read_value[unit];
        read_error = bank_read_error[unit];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status and error reports
  // ---------------------------------------------------------------------------
  logic [3:0] lost_now;

  always_comb begin
    ready                     = 1'b1;
    lost_now                  = '0;
    scrub_corrected_count     = '0;
    scrub_uncorrectable_count = '0;
    restarted_count           = '0;
    restarted_index           = '0;
    for (int unit = COUNTER_UNITS - 1; unit >= 0; unit--) begin
      ready                     = ready && bank_ready[unit];
      lost_now                  = lost_now + 4'(bank_lost[unit]);
      scrub_corrected_count     = scrub_corrected_count + 4'(bank_scrub_corrected[unit]);
      scrub_uncorrectable_count = scrub_uncorrectable_count + 4'(bank_scrub_uncorrectable[unit]);
      restarted_count           = restarted_count + 4'(bank_restarted[unit]);
      if (bank_restarted[unit]) begin
        restarted_index = (unsigned'(unit + 1) << 16) |
            (32'(bank_restarted_addr[unit] >> BEAM_W) << 8) |
            32'(bank_restarted_addr[unit][BEAM_W-1:0]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      lost_count <= '0;
    end else if (lost_now != '0) begin
      lost_count <= (lost_count > 32'hFFFF_FFFF - 32'(lost_now)) ? 32'hFFFF_FFFF :
          lost_count + 32'(lost_now);
    end
  end

endmodule
