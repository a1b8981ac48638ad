// =============================================================================
// pmt_tb_software.svh : host software reading the candidate ring
// =============================================================================

class pmt_tb_software;
  virtual pmt_tb_axil_if        vif;
  pmt_tb_axil_driver            registers;
  pmt_tb_host_port              host;
  pmt_tb_scoreboard             scoreboard;

  // Ring settings seen in the register writes
  logic                  [63:0] ring_base;
  int unsigned                  ring_entries;
  int unsigned                  consumer;

  bit                           enabled;
  bit                           busy;
  int unsigned                  poll_min;
  int unsigned                  poll_max;
  int unsigned                  batch_max;

  int unsigned                  polls;
  int unsigned                  interrupts;
  int unsigned                  records_read;
  int unsigned                  records_failed;
  int unsigned                  largest_backlog;

  // Error-log entries drained while the run goes on, so that none overflows
  bit                           collect_log;
  log_entry_t                   log_entries     [$];

  function new(virtual pmt_tb_axil_if vif, pmt_tb_axil_driver registers, pmt_tb_host_port host,
               pmt_tb_scoreboard scoreboard);
    this.vif        = vif;
    this.registers  = registers;
    this.host       = host;
    this.scoreboard = scoreboard;
  endfunction

  // Follows the configuration writes so that the ring geometry needs no
  // second source
  function void observe_write(logic [15:0] address, logic [31:0] data);
    case (address)
      REG_RING_BASE_LOW: ring_base[31:0] = {data[31:5], 5'b0};
      REG_RING_BASE_HIGH: ring_base[63:32] = data;
      REG_RING_ENTRIES: ring_entries = data;
      REG_RING_CONSUMER: consumer = data;
      default: ;
    endcase
    host.window_base  = ring_base;
    host.window_bytes = 32 * longint'(ring_entries);
  endfunction

  // After a core reset the ring registers are back at 0
  function void forget();
    ring_base    = '0;
    ring_entries = 0;
    consumer     = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------
  task automatic drain_log();
    logic       [31:0] head;
    log_entry_t        entry;

    forever begin
      registers.read_okay(REG_LOG_HEAD, head);
      if (head[31] !== 1'b1) break;
      registers.read_okay(REG_LOG_INFO, entry.info);
      registers.write_okay(REG_LOG_POP, 32'h1);
      entry.unit   = int'(head[19:16]);
      entry.code   = int'(head[15:8]);
      entry.beam   = int'(head[7:0]);
      entry.mask   = '1;
      entry.subset = 1'b0;
      log_entries.push_back(entry);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Ring service
  // ---------------------------------------------------------------------------
  task automatic service();
    logic [31:0] producer;
    int unsigned batch = 0;
    int unsigned backlog;

    if (collect_log) drain_log();

    // Interrupt status first, so that a record completed later raises it again
    registers.write_okay(REG_IRQ_STATUS, IRQ_RECORDS);
    registers.read_okay(REG_RING_PRODUCER, producer);
    if (ring_entries == 0) return;
    if (producer >= ring_entries) begin
      pmt_tb_log::error("software", $sformatf(
                        "RING_PRODUCER reads %0d with %0d entries", producer, ring_entries));
      return;
    end
    backlog = (producer + ring_entries - consumer) % ring_entries;
    if (backlog > largest_backlog) largest_backlog = backlog;

    while (consumer != producer) begin
      logic [ 63:0] address = ring_base + 64'(32 * consumer);
      logic [255:0] value;
      bit           failed = host.take_failed(address);
      if (failed) records_failed++;
      else if (!host.read_record(address, value)) begin
        pmt_tb_log::error("software", $sformatf(
                          "ring entry %0d at 0x%h is below the producer index but was never written",
                          consumer,
                          address
                          ));
      end
      if (!failed) scoreboard.check(record_t'(value), consumer);
      records_read++;
      consumer = (consumer + 1) % ring_entries;
      batch++;
      if (batch >= batch_max || consumer == producer) begin
        registers.write_okay(REG_RING_CONSUMER, consumer);
        batch = 0;
      end
    end
  endtask

  task run();
    forever begin
      int unsigned wait_cycles = $urandom_range(poll_max, poll_min);
      bit          interrupted = 1'b0;
      for (int unsigned cycle = 0; cycle < wait_cycles; cycle++) begin
        @(posedge vif.clk);
        if (vif.irq === 1'b1 && cycle >= poll_min / 4) begin
          interrupted = 1'b1;
          break;
        end
      end
      if (!enabled || vif.reset_n !== 1'b1) continue;
      busy = 1'b1;
      if (interrupted) interrupts++;
      else polls++;
      service();
      busy = 1'b0;
    end
  endtask

  // Stops the service loop at its next idle point
  task automatic pause();
    enabled = 1'b0;
    while (busy) @(posedge vif.clk);
  endtask

  // One last pass over the ring at the end of a run
  task automatic drain();
    busy = 1'b1;
    service();
    busy = 1'b0;
  endtask
endclass
