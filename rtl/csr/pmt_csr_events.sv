// =============================================================================
// pmt_csr_events.sv : interrupts, own events, scrub pacing and measurement
// =============================================================================

module pmt_csr_events
  import pmt_pkg::*;
  import pmt_csr_map_pkg::*;
#(
    localparam int SCRUB_UNITS = SCRUB_PORTS - 1,
    localparam int CSR_EVENTS = 22,
    localparam int OWN_KINDS = 6,
    localparam int IRQ_BITS = 8
) (
    input  logic                          clk,
    input  logic                          reset,
    // Register writes
    input  logic         [  IRQ_BITS-1:0] irq_clear,
    input  logic         [  IRQ_BITS-1:0] irq_force,
    input  logic         [  IRQ_BITS-1:0] irq_enable,
    output logic         [  IRQ_BITS-1:0] irq_status,
    output logic                          irq,
    input  logic                          measure_run,
    input  logic                          measure_clear,
    output logic         [          31:0] measure_cycles,
    output logic         [          31:0] measure_busy,
    input  logic         [          31:0] scrub_interval,
    input  logic                          rams_ready,
    output logic                          scrub_tick,
    // Event sources
    input  logic                          write_rejected,
    input  logic         [CSR_ADDR_W-1:0] rejected_address,
    input  logic                          commit_rejected,
    input  block_t                        commit_block,
    input  logic                          commit_applied,
    input  logic                          plan_load_error,
    input  logic                          delay_load_error,
    input  logic                          fatal_error,
    input  logic                          stage2_busy,
    input  logic                          dma_interrupt,
    input  logic                          log_pushed,
    input  logic                          log_dropped,
    input  scrub_count_t                  scrub_corrected        [SCRUB_UNITS],
    input  scrub_count_t                  scrub_uncorrectable    [SCRUB_UNITS],
    input  scrub_count_t                  coi_corrected,
    input  scrub_count_t                  coi_uncorrectable,
    input  logic         [           3:0] own_scrub_corrected,
    input  logic         [           3:0] own_scrub_uncorrectable,
    input  logic         [           3:0] counter_restarted,
    input  logic         [          31:0] counter_restarted_index,
    // Towards the counters and the log
    output scrub_count_t                  csr_event              [ CSR_EVENTS],
    output logic                          own_event              [  OWN_KINDS],
    output logic         [          31:0] own_info               [  OWN_KINDS]
);

  // Own counter ids as plain integers
  localparam int ID_WRITE_REJECTED = int'(PMT_CSR_COUNT_WRITE_REJECTED);
  localparam int ID_COMMIT_REJECTED = int'(PMT_CSR_COUNT_COMMIT_REJECTED);
  localparam int ID_PLAN_LOAD_ERROR = int'(PMT_CSR_COUNT_PLAN_LOAD_ERROR);
  localparam int ID_DELAY_LOAD_ERROR = int'(PMT_CSR_COUNT_DELAY_LOAD_ERROR);
  localparam int ID_ECC_CORRECTED = int'(PMT_CSR_COUNT_ECC_CORRECTED);
  localparam int ID_ECC_UNCORRECTABLE = int'(PMT_CSR_COUNT_ECC_UNCORRECTABLE);
  localparam int ID_COUNTER_RESTARTED = int'(PMT_CSR_COUNT_COUNTER_RESTARTED);
  localparam int ID_COMMIT_DONE = int'(PMT_CSR_COUNT_COMMIT_DONE);
  localparam int ID_ECC_CORRECTED_COI = int'(PMT_CSR_COUNT_ECC_CORRECTED_COI);
  localparam int ID_ECC_UNCORRECTABLE_COI = int'(PMT_CSR_COUNT_ECC_UNCORRECTABLE_COI);

  // ---------------------------------------------------------------------------
  // Measurement
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset || measure_clear) begin
      measure_cycles <= '0;
      measure_busy   <= '0;
    end else if (measure_run) begin
      if (measure_cycles != 32'hFFFF_FFFF) begin
        measure_cycles <= measure_cycles + 1'b1;
      end
      if (stage2_busy && measure_busy != 32'hFFFF_FFFF) begin
        measure_busy <= measure_busy + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scrub pacing
  // ---------------------------------------------------------------------------
  logic [31:0] scrub_count;

  always_ff @(posedge clk) begin
    if (reset) begin
      scrub_count <= '0;
      scrub_tick  <= 1'b0;
    end else if (scrub_interval == 32'h0 || !rams_ready) begin
      scrub_count <= '0;
      scrub_tick  <= 1'b0;
    end else if (scrub_count >= scrub_interval - 1'b1) begin
      scrub_count <= '0;
      scrub_tick  <= 1'b1;
    end else begin
      scrub_count <= scrub_count + 1'b1;
      scrub_tick  <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------
  logic       plan_error_seen;
  logic       delay_error_seen;
  logic       plan_error_rise;
  logic       delay_error_rise;
  logic [7:0] uncorrectable_mask;

  assign plan_error_rise  = plan_load_error && !plan_error_seen;
  assign delay_error_rise = delay_load_error && !delay_error_seen;

  always_ff @(posedge clk) begin
    if (reset) begin
      plan_error_seen  <= 1'b0;
      delay_error_seen <= 1'b0;
    end else begin
      plan_error_seen  <= plan_load_error;
      delay_error_seen <= delay_load_error;
    end
  end

  always_comb begin
    for (int port = 0; port < SCRUB_UNITS; port++) begin
      uncorrectable_mask[port] = scrub_uncorrectable[port] != '0;
    end
    uncorrectable_mask[SCRUB_UNITS]   = own_scrub_uncorrectable != '0;
    uncorrectable_mask[SCRUB_UNITS+1] = coi_uncorrectable != '0;
  end

  always_comb begin
    for (int id = 0; id < CSR_EVENTS; id++) begin
      csr_event[id] = '0;
    end
    csr_event[ID_WRITE_REJECTED]   = SCRUB_COUNT_W'(write_rejected);
    csr_event[ID_COMMIT_REJECTED]  = SCRUB_COUNT_W'(commit_rejected);
    csr_event[ID_PLAN_LOAD_ERROR]  = SCRUB_COUNT_W'(plan_error_rise);
    csr_event[ID_DELAY_LOAD_ERROR] = SCRUB_COUNT_W'(delay_error_rise);
    for (int port = 0; port < SCRUB_UNITS; port++) begin
      csr_event[ID_ECC_CORRECTED+port]     = scrub_corrected[port];
      csr_event[ID_ECC_UNCORRECTABLE+port] = scrub_uncorrectable[port];
    end
    csr_event[ID_ECC_CORRECTED+SCRUB_UNITS]     = SCRUB_COUNT_W'(own_scrub_corrected);
    csr_event[ID_ECC_UNCORRECTABLE+SCRUB_UNITS] = SCRUB_COUNT_W'(own_scrub_uncorrectable);
    csr_event[ID_COUNTER_RESTARTED]             = SCRUB_COUNT_W'(counter_restarted);
    csr_event[ID_COMMIT_DONE]                   = SCRUB_COUNT_W'(commit_applied);
    csr_event[ID_ECC_CORRECTED_COI]             = coi_corrected;
    csr_event[ID_ECC_UNCORRECTABLE_COI]         = coi_uncorrectable;
  end

  always_comb begin
    own_event[0] = write_rejected;
    own_info[0]  = 32'(rejected_address);
    own_event[1] = commit_rejected;
    own_info[1]  = 32'(commit_block);
    own_event[2] = plan_error_rise;
    own_info[2]  = 32'd0;
    own_event[3] = delay_error_rise;
    own_info[3]  = 32'd1;
    own_event[4] = uncorrectable_mask != '0;
    own_info[4]  = 32'(uncorrectable_mask);
    own_event[5] = counter_restarted != '0;
    own_info[5]  = counter_restarted_index;
  end

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  // A source that sets a bit in the cycle of its clearing write wins
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_next;

  always_comb begin
    irq_set    = irq_force;
    irq_set[0] = irq_set[0] || dma_interrupt;
    irq_set[1] = irq_set[1] || log_pushed;
    irq_set[2] = irq_set[2] || log_dropped;
    irq_set[3] = irq_set[3] || fatal_error;
    irq_set[4] = irq_set[4] || commit_applied;
    irq_set[5] = irq_set[5] || plan_error_rise || delay_error_rise;
    irq_set[6] = irq_set[6] || uncorrectable_mask != '0 || counter_restarted != '0;
    irq_set[7] = irq_set[7] || write_rejected || commit_rejected;
    irq_next   = (irq_status & ~irq_clear) | irq_set;
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      irq_status <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= irq_next;
      irq        <= (irq_next & irq_enable) != '0;
    end
  end

endmodule
