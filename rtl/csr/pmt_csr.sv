// =============================================================================
// pmt_csr.sv : register block of Piemontite-FRB
// =============================================================================

module pmt_csr
  import pmt_pkg::*;
  import pmt_csr_map_pkg::*;
#(
    parameter bit ENABLE_COINCIDENCE = 1'b1,
    parameter bit ENABLE_ZERO_DM = 1'b1
) (
    input  logic                                   clk,
    input  logic                                   reset,
    // Register port
    input  logic                  [CSR_ADDR_W-1:0] s_axil_awaddr,
    input  logic                                   s_axil_awvalid,
    output logic                                   s_axil_awready,
    input  logic                  [CSR_DATA_W-1:0] s_axil_wdata,
    input  logic                  [           3:0] s_axil_wstrb,
    input  logic                                   s_axil_wvalid,
    output logic                                   s_axil_wready,
    output logic                  [           1:0] s_axil_bresp,
    output logic                                   s_axil_bvalid,
    input  logic                                   s_axil_bready,
    input  logic                  [CSR_ADDR_W-1:0] s_axil_araddr,
    input  logic                                   s_axil_arvalid,
    output logic                                   s_axil_arready,
    output logic                  [CSR_DATA_W-1:0] s_axil_rdata,
    output logic                  [           1:0] s_axil_rresp,
    output logic                                   s_axil_rvalid,
    input  logic                                   s_axil_rready,
    output logic                                   irq,
    // Configuration
    output cfg_network_t                           cfg_network,
    output binding_t                               bindings        [BINDING_ENTRIES],
    output cfg_reorder_t                           cfg_reorder,
    output cfg_search_t                            cfg_search      [              2],
    output cfg_memory_t                            cfg_memory,
    output cfg_output_t                            cfg_output,
    // Commit
    output logic                                   commit_pending,
    output block_t                                 commit_block,
    output logic                                   commit_new_epoch,
    output logic                                   current_bank,
    input  logic                                   commit_passed,
    input  logic                                   block_retired,
    input  beam_t                                  retired_beam,
    input  logic                                   retired_bank,
    // Bank use seen on the slot and spectrum ports
    input  logic                                   slot_valid,
    input  logic                                   slot_ready,
    input  logic                                   slot_bank,
    input  logic                                   spectrum_valid,
    input  logic                                   spectrum_ready,
    input  logic                                   spectrum_last,
    input  beam_t                                  spectrum_beam,
    input  sample_index_t                          spectrum_index,
    input  logic                                   spectrum_epoch,
    input  logic                                   spectrum_bank,
    // Table loading
           pmt_table_if.loader                     plan_table,
           pmt_table_if.loader                     delay_table,
    // Counters
           pmt_count_if.sink                       count_ing,
           pmt_count_if.sink                       count_rob,
           pmt_count_if.sink                       count_nrm,
           pmt_count_if.sink                       count_mem,
           pmt_count_if.sink                       count_sb1,
           pmt_count_if.sink                       count_sb2,
           pmt_count_if.sink                       count_box,
           pmt_count_if.sink                       count_cnd,
           pmt_count_if.sink                       count_coi,
           pmt_count_if.sink                       count_dma,
    // Error log
           pmt_log_if.sink                         log_ing,
           pmt_log_if.sink                         log_rob,
           pmt_log_if.sink                         log_nrm,
           pmt_log_if.sink                         log_mem,
           pmt_log_if.sink                         log_sb1,
           pmt_log_if.sink                         log_sb2,
           pmt_log_if.sink                         log_box,
           pmt_log_if.sink                         log_cnd,
           pmt_log_if.sink                         log_coi,
           pmt_log_if.sink                         log_dma,
    // Scrubbing
           pmt_scrub_if.requester                  scrub_nrm,
           pmt_scrub_if.requester                  scrub_rob,
           pmt_scrub_if.requester                  scrub_sb1,
           pmt_scrub_if.requester                  scrub_sb2,
           pmt_scrub_if.requester                  scrub_box,
           pmt_scrub_if.requester                  scrub_cnd,
           pmt_scrub_if.requester                  scrub_coi,
    // Log entries that pmt_coi could not queue
    input  logic                  [           1:0] coi_log_dropped,
    // Status and host ring
    input  logic                                   rams_cleared,
    input  logic                                   fatal_error,
    input  logic                                   stage2_busy,
    input  logic                                   dma_interrupt,
    input  logic                  [          31:0] ring_producer,
    output logic                  [          31:0] ring_consumer
);

  localparam int UNIT_PORTS = COUNTER_UNITS - 1;
  localparam int SCRUB_UNITS = SCRUB_PORTS - 1;
  localparam int CSR_EVENTS = 22;
  localparam int OWN_KINDS = 6;
  localparam int LOG_DEPTH = 32;
  localparam int LOG_COUNT_W = $clog2(LOG_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Unit ports gathered in unit-number order
  // ---------------------------------------------------------------------------
  logic                            count_valid        [ UNIT_PORTS];
  logic         [COUNTER_ID_W-1:0] count_counter      [ UNIT_PORTS];
  beam_t                           count_beam         [ UNIT_PORTS];
  logic                            log_valid          [ UNIT_PORTS];
  log_event_t                      log_entry          [ UNIT_PORTS];
  logic                            log_ready          [ UNIT_PORTS];
  scrub_count_t                    scrub_corrected    [SCRUB_UNITS];
  scrub_count_t                    scrub_uncorrectable[SCRUB_UNITS];
  logic                            scrub_tick;

  assign count_valid = '{
          count_ing.valid,
          count_rob.valid,
          count_nrm.valid,
          count_mem.valid,
          count_sb1.valid,
          count_sb2.valid,
          count_box.valid,
          count_cnd.valid,
          count_coi.valid,
          count_dma.valid
      };
  assign count_counter = '{
          count_ing.counter,
          count_rob.counter,
          count_nrm.counter,
          count_mem.counter,
          count_sb1.counter,
          count_sb2.counter,
          count_box.counter,
          count_cnd.counter,
          count_coi.counter,
          count_dma.counter
      };
  assign count_beam = '{
          count_ing.beam,
          count_rob.beam,
          count_nrm.beam,
          count_mem.beam,
          count_sb1.beam,
          count_sb2.beam,
          count_box.beam,
          count_cnd.beam,
          count_coi.beam,
          count_dma.beam
      };
  assign log_valid = '{
          log_ing.valid,
          log_rob.valid,
          log_nrm.valid,
          log_mem.valid,
          log_sb1.valid,
          log_sb2.valid,
          log_box.valid,
          log_cnd.valid,
          log_coi.valid,
          log_dma.valid
      };
  assign log_entry = '{
          log_ing.event_entry,
          log_rob.event_entry,
          log_nrm.event_entry,
          log_mem.event_entry,
          log_sb1.event_entry,
          log_sb2.event_entry,
          log_box.event_entry,
          log_cnd.event_entry,
          log_coi.event_entry,
          log_dma.event_entry
      };

  assign log_ing.ready = log_ready[0];
  assign log_rob.ready = log_ready[1];
  assign log_nrm.ready = log_ready[2];
  assign log_mem.ready = log_ready[3];
  assign log_sb1.ready = log_ready[4];
  assign log_sb2.ready = log_ready[5];
  assign log_box.ready = log_ready[6];
  assign log_cnd.ready = log_ready[7];
  assign log_coi.ready = log_ready[8];
  assign log_dma.ready = log_ready[9];

  // Scrub ports in counter-id order: nrm, rob, sb1, sb2, box, cnd
  assign scrub_nrm.tick = scrub_tick;
  assign scrub_rob.tick = scrub_tick;
  assign scrub_sb1.tick = scrub_tick;
  assign scrub_sb2.tick = scrub_tick;
  assign scrub_box.tick = scrub_tick;
  assign scrub_cnd.tick = scrub_tick;
  assign scrub_coi.tick = scrub_tick;

  // ---------------------------------------------------------------------------
  // Status inputs registered on entry
  // ---------------------------------------------------------------------------
  scrub_count_t coi_corrected;
  scrub_count_t coi_uncorrectable;
  logic         cleared_held;
  logic         busy_held;

  always_ff @(posedge clk) begin
    if (reset) begin
      scrub_corrected     <= '{default: '0};
      scrub_uncorrectable <= '{default: '0};
      coi_corrected       <= '0;
      coi_uncorrectable   <= '0;
      cleared_held        <= 1'b0;
      busy_held           <= 1'b0;
    end else begin
      scrub_corrected <= '{
          scrub_nrm.corrected,
          scrub_rob.corrected,
          scrub_sb1.corrected,
          scrub_sb2.corrected,
          scrub_box.corrected,
          scrub_cnd.corrected
      };
      scrub_uncorrectable <= '{
          scrub_nrm.uncorrectable,
          scrub_rob.uncorrectable,
          scrub_sb1.uncorrectable,
          scrub_sb2.uncorrectable,
          scrub_box.uncorrectable,
          scrub_cnd.uncorrectable
      };
      coi_corrected <= scrub_coi.corrected;
      coi_uncorrectable <= scrub_coi.uncorrectable;
      cleared_held <= rams_cleared;
      busy_held <= stage2_busy;
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4-Lite front end
  // ---------------------------------------------------------------------------
  logic                  access_valid;
  logic                  access_write;
  logic [CSR_ADDR_W-1:0] access_address;
  logic [CSR_DATA_W-1:0] access_data;
  logic [           3:0] access_strobe;
  logic                  access_done;
  logic [CSR_DATA_W-1:0] access_read_data;
  logic [           1:0] access_response;

  pmt_csr_axil u_axil (
      .clk             (clk),
      .reset           (reset),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .access_valid    (access_valid),
      .access_write    (access_write),
      .access_address  (access_address),
      .access_data     (access_data),
      .access_strobe   (access_strobe),
      .access_done     (access_done),
      .access_read_data(access_read_data),
      .access_response (access_response)
  );

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  logic                               counter_read_request;
  logic         [                3:0] counter_read_unit;
  logic         [LOCAL_COUNTER_W-1:0] counter_read_local;
  beam_t                              counter_read_beam;
  logic                               counter_read_done;
  logic         [               31:0] counter_read_value;
  logic                               counter_read_error;
  logic                               counters_ready;
  logic         [               31:0] counter_lost;
  logic         [                3:0] own_scrub_corrected;
  logic         [                3:0] own_scrub_uncorrectable;
  logic         [                3:0] counter_scrub_corrected;
  logic         [                3:0] counter_scrub_uncorrectable;
  logic                               log_scrub_corrected;
  logic                               log_scrub_uncorrectable;
  logic         [                3:0] counter_restarted;
  logic         [               31:0] counter_restarted_index;
  scrub_count_t                       csr_event                   [CSR_EVENTS];
  logic                               own_event                   [ OWN_KINDS];
  logic         [               31:0] own_info                    [ OWN_KINDS];
  logic                               log_pop;
  logic                               log_head_valid;
  log_event_t                         log_head;
  logic         [    LOG_COUNT_W-1:0] log_count;
  logic                               log_pushed;
  logic                               log_dropped;
  logic                               log_overflow_clear;
  logic         [               31:0] log_overflow_count;

  assign plan_table.write_bank   = !current_bank;
  assign plan_table.active_bank  = current_bank;
  assign delay_table.write_bank  = !current_bank;
  assign delay_table.active_bank = current_bank;

  localparam int IRQ_BITS = 8;

  logic [  IRQ_BITS-1:0] irq_clear;
  logic [  IRQ_BITS-1:0] irq_force;
  logic [  IRQ_BITS-1:0] irq_enable;
  logic [  IRQ_BITS-1:0] irq_status;
  logic                  measure_run;
  logic                  measure_clear;
  logic [          31:0] measure_cycles;
  logic [          31:0] measure_busy;
  logic [          31:0] scrub_interval;
  logic                  write_rejected;
  logic [CSR_ADDR_W-1:0] rejected_address;
  logic                  commit_rejected;
  logic                  commit_applied;
  logic                  commit_accept;
  logic                  accept_new_epoch;
  logic                  bank_locked;
  logic                  rams_ready;

  pmt_csr_regs #(
      .ENABLE_COINCIDENCE(ENABLE_COINCIDENCE),
      .ENABLE_ZERO_DM    (ENABLE_ZERO_DM)
  ) u_regs (
      .clk                 (clk),
      .reset               (reset),
      .access_valid        (access_valid),
      .access_write        (access_write),
      .access_address      (access_address),
      .access_data         (access_data),
      .access_strobe       (access_strobe),
      .access_done         (access_done),
      .access_read_data    (access_read_data),
      .access_response     (access_response),
      .cfg_network         (cfg_network),
      .bindings            (bindings),
      .cfg_reorder         (cfg_reorder),
      .cfg_search          (cfg_search),
      .cfg_memory          (cfg_memory),
      .cfg_output          (cfg_output),
      .commit_block        (commit_block),
      .commit_accept       (commit_accept),
      .accept_new_epoch    (accept_new_epoch),
      .commit_pending      (commit_pending),
      .commit_new_epoch    (commit_new_epoch),
      .current_bank        (current_bank),
      .bank_locked         (bank_locked),
      .plan_write_valid    (plan_table.write_valid),
      .plan_write_address  (plan_table.write_address),
      .plan_write_data     (plan_table.write_data),
      .plan_bank_busy      (plan_table.bank_busy),
      .plan_load_error     (plan_table.load_error),
      .plan_cost           (plan_table.plan_cost),
      .delay_write_valid   (delay_table.write_valid),
      .delay_write_address (delay_table.write_address),
      .delay_write_data    (delay_table.write_data),
      .delay_bank_busy     (delay_table.bank_busy),
      .delay_load_error    (delay_table.load_error),
      .delay_cost          (delay_table.plan_cost),
      .fatal_error         (fatal_error),
      .ring_producer       (ring_producer),
      .ring_consumer       (ring_consumer),
      .irq_clear           (irq_clear),
      .irq_force           (irq_force),
      .irq_enable          (irq_enable),
      .irq_status          (irq_status),
      .measure_run         (measure_run),
      .measure_clear       (measure_clear),
      .measure_cycles      (measure_cycles),
      .measure_busy        (measure_busy),
      .scrub_interval      (scrub_interval),
      .write_rejected      (write_rejected),
      .rejected_address    (rejected_address),
      .commit_rejected     (commit_rejected),
      .counter_read_request(counter_read_request),
      .counter_read_unit   (counter_read_unit),
      .counter_read_local  (counter_read_local),
      .counter_read_beam   (counter_read_beam),
      .counter_read_done   (counter_read_done),
      .counter_read_value  (counter_read_value),
      .counter_read_error  (counter_read_error),
      .counters_ready      (counters_ready),
      .rams_cleared        (cleared_held),
      .rams_ready          (rams_ready),
      .counter_lost        (counter_lost),
      .log_pop             (log_pop),
      .log_head_valid      (log_head_valid),
      .log_head            (log_head),
      .log_count           (log_count),
      .log_overflow_clear  (log_overflow_clear),
      .log_overflow_count  (log_overflow_count)
  );

  // ---------------------------------------------------------------------------
  // Commit and bank lock
  // ---------------------------------------------------------------------------
  pmt_csr_commit u_commit (
      .clk             (clk),
      .reset           (reset),
      .commit_accept   (commit_accept),
      .accept_new_epoch(accept_new_epoch),
      .commit_passed   (commit_passed),
      .commit_applied  (commit_applied),
      .commit_pending  (commit_pending),
      .commit_new_epoch(commit_new_epoch),
      .current_bank    (current_bank),
      .bank_locked     (bank_locked),
      .block_retired   (block_retired),
      .retired_beam    (retired_beam),
      .retired_bank    (retired_bank),
      .slot_valid      (slot_valid),
      .slot_ready      (slot_ready),
      .slot_bank       (slot_bank),
      .spectrum_valid  (spectrum_valid),
      .spectrum_ready  (spectrum_ready),
      .spectrum_last   (spectrum_last),
      .spectrum_beam   (spectrum_beam),
      .spectrum_index  (spectrum_index),
      .spectrum_epoch  (spectrum_epoch),
      .spectrum_bank   (spectrum_bank)
  );

  // ---------------------------------------------------------------------------
  // Interrupts, own events, scrub pacing and measurement
  // ---------------------------------------------------------------------------
  pmt_csr_events u_events (
      .clk                    (clk),
      .reset                  (reset),
      .irq_clear              (irq_clear),
      .irq_force              (irq_force),
      .irq_enable             (irq_enable),
      .irq_status             (irq_status),
      .irq                    (irq),
      .measure_run            (measure_run),
      .measure_clear          (measure_clear),
      .measure_cycles         (measure_cycles),
      .measure_busy           (measure_busy),
      .scrub_interval         (scrub_interval),
      .scrub_tick             (scrub_tick),
      .rams_ready             (rams_ready),
      .write_rejected         (write_rejected),
      .rejected_address       (rejected_address),
      .commit_rejected        (commit_rejected),
      .commit_block           (commit_block),
      .commit_applied         (commit_applied),
      .plan_load_error        (plan_table.load_error),
      .delay_load_error       (delay_table.load_error),
      .fatal_error            (fatal_error),
      .stage2_busy            (busy_held),
      .dma_interrupt          (dma_interrupt),
      .log_pushed             (log_pushed),
      .log_dropped            (log_dropped),
      .scrub_corrected        (scrub_corrected),
      .scrub_uncorrectable    (scrub_uncorrectable),
      .coi_corrected          (coi_corrected),
      .coi_uncorrectable      (coi_uncorrectable),
      .own_scrub_corrected    (own_scrub_corrected),
      .own_scrub_uncorrectable(own_scrub_uncorrectable),
      .counter_restarted      (counter_restarted),
      .counter_restarted_index(counter_restarted_index),
      .csr_event              (csr_event),
      .own_event              (own_event),
      .own_info               (own_info)
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  pmt_csr_counters u_counters (
      .clk                      (clk),
      .reset                    (reset),
      .count_valid              (count_valid),
      .count_counter            (count_counter),
      .count_beam               (count_beam),
      .csr_event                (csr_event),
      .read_request             (counter_read_request),
      .read_unit                (counter_read_unit),
      .read_local               (counter_read_local),
      .read_beam                (counter_read_beam),
      .read_done                (counter_read_done),
      .read_value               (counter_read_value),
      .read_error               (counter_read_error),
      .scrub_tick               (scrub_tick),
      .scrub_corrected_count    (counter_scrub_corrected),
      .scrub_uncorrectable_count(counter_scrub_uncorrectable),
      .ready                    (counters_ready),
      .lost_count               (counter_lost),
      .restarted_count          (counter_restarted),
      .restarted_index          (counter_restarted_index)
  );

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------
  pmt_csr_log u_log (
      .clk                (clk),
      .reset              (reset),
      .log_valid          (log_valid),
      .log_entry          (log_entry),
      .log_ready          (log_ready),
      .own_event          (own_event),
      .own_info           (own_info),
      .pop                (log_pop),
      .head_valid         (log_head_valid),
      .head               (log_head),
      .count              (log_count),
      .pushed             (log_pushed),
      .dropped            (log_dropped),
      .unit_dropped       (coi_log_dropped),
      .overflow_clear     (log_overflow_clear),
      .overflow_count     (log_overflow_count),
      .scrub_tick         (scrub_tick),
      .scrub_corrected    (log_scrub_corrected),
      .scrub_uncorrectable(log_scrub_uncorrectable)
  );

  // Reports of the counter banks and the log RAM together
  assign own_scrub_corrected = counter_scrub_corrected + 4'(log_scrub_corrected);
  assign own_scrub_uncorrectable = counter_scrub_uncorrectable + 4'(log_scrub_uncorrectable);

endmodule
