// =============================================================================
// tb_csr.sv : register block tests against a model of its spec
// =============================================================================
`timescale 1ns / 1ps

module tb_csr;
  import pmt_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map, typed from the register specification
  // ---------------------------------------------------------------------------
  localparam logic [15:0] ID = 16'h0000, VERSION = 16'h0004, BUILD = 16'h0008;
  localparam logic [15:0] SCRATCH = 16'h000C, STATUS = 16'h0010, SCRUB_INTERVAL = 16'h0014;
  localparam logic [15:0] IRQ_STATUS = 16'h0020, IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] IRQ_PENDING = 16'h0028, IRQ_FORCE = 16'h002C;
  localparam logic [15:0] COMMIT_CONTROL = 16'h0030, COMMIT_BLOCK = 16'h0034;
  localparam logic [15:0] MEASURE_CONTROL = 16'h0040, MEASURE_CYCLES = 16'h0044;
  localparam logic [15:0] MEASURE_BUSY = 16'h0048;
  localparam logic [15:0] RING_PRODUCER = 16'h012C, RING_CONSUMER = 16'h0130;
  localparam logic [15:0] COUNTER_INDEX = 16'h0140, COUNTER_DATA = 16'h0144;
  localparam logic [15:0] COUNTER_LOST = 16'h0148;
  localparam logic [15:0] LOG_STATUS = 16'h0160, LOG_HEAD = 16'h0164, LOG_INFO = 16'h0168;
  localparam logic [15:0] LOG_POP = 16'h016C, LOG_OVERFLOW = 16'h0170;
  localparam logic [15:0] PLAN_PAGE = 16'h0180, DELAY_PAGE = 16'h0184;
  localparam logic [15:0] PLAN_COST = 16'h0188, DELAY_COST = 16'h018C;
  localparam logic [15:0] BANK0 = 16'h0200, BANK1 = 16'h0220, BINDING0 = 16'h0400;
  localparam logic [15:0] MASK0 = 16'h0600, MASK1 = 16'h0680;
  localparam logic [15:0] PLAN_WINDOW = 16'h8000, DELAY_WINDOW = 16'hC000;

  localparam logic [1:0] OKAY = 2'b00, SLVERR = 2'b10, DECERR = 2'b11;

  typedef enum {
    RW,
    RO,
    WO,
    W1C,
    WC
  } access_t;

  typedef struct {
    logic [15:0]     offset;
    access_t access;
    logic [31:0]     reset_value;
    logic [31:0]     writable;
  } register_t;

  // Reduced-size reset values from the size table
  register_t map[$];

  initial begin
    map = '{
        '{16'h0000, RO, 32'h504D5446, 32'h0},
        '{16'h0004, RO, 32'h00010000, 32'h0},
        '{16'h0008, RO, 32'h03100804, 32'h0},
        '{16'h000C, RW, 32'h00000000, 32'hFFFFFFFF},
        '{16'h0014, RW, 32'h00000400, 32'hFFFFFFFF},
        '{16'h0020, W1C, 32'h00000000, 32'h0},
        '{16'h0024, RW, 32'h00000000, 32'h000000FF},
        '{16'h0028, RO, 32'h00000000, 32'h0},
        '{16'h002C, WO, 32'h00000000, 32'h0},
        '{16'h0030, WO, 32'h00000000, 32'h0},
        '{16'h0034, RW, 32'h00000000, 32'h07FFFFFF},
        '{16'h0040, RW, 32'h00000001, 32'h00000001},
        '{16'h0080, RW, 32'h00000000, 32'hFFFFFFFF},
        '{16'h0084, RW, 32'h00000000, 32'h0000FFFF},
        '{16'h0088, RW, 32'h00000000, 32'hFFFFFFFF},
        '{16'h008C, RW, 32'h00000000, 32'h0000FFFF},
        '{16'h0090, RW, 32'h00000000, 32'h00000FFF},
        '{16'h00A0, RW, 32'h00000080, 32'h0000FFFF},
        '{16'h00A4, RW, 32'h00008000, 32'hFFFFFFFF},
        '{16'h00A8, RW, 32'h00000002, 32'h0000000F},
        '{16'h00C0, RW, 32'h00000000, 32'hFFFFFFFF},
        '{16'h00C4, RW, 32'h00000000, 32'h000000FF},
        '{16'h00C8, RW, 32'h00040000, 32'hFFFFFFFF},
        '{16'h00CC, RW, 32'h00000000, 32'h000000FF},
        '{16'h00D0, RW, 32'h00000810, 32'h0000FFFF},
        '{16'h00D4, RW, 32'h00004000, 32'h0000FFFF},
        '{16'h0100, RW, 32'h00000002, 32'h000000FF},
        '{16'h0104, RW, 32'h00010000, 32'hFFFFFFFF},
        '{16'h0108, RW, 32'h00000010, 32'h0000FFFF},
        '{16'h010C, RW, 32'h00000400, 32'h00000F03},
        '{16'h0120, RW, 32'h00000000, 32'hFFFFFFE0},
        '{16'h0124, RW, 32'h00000000, 32'hFFFFFFFF},
        '{16'h0128, RW, 32'h00000000, 32'hFFFFFFFF},
        '{16'h012C, RO, 32'h00000000, 32'h0},
        '{16'h0130, RW, 32'h00000000, 32'hFFFFFFFF},
        '{16'h0134, RW, 32'h00000008, 32'h0000FFFF},
        '{16'h0138, RW, 32'h00001000, 32'hFFFFFFFF},
        '{16'h0140, RW, 32'h00000000, 32'h800F1FFF},
        '{16'h0148, RO, 32'h00000000, 32'h0},
        '{16'h0160, RO, 32'h00000000, 32'h0},
        '{16'h0164, RO, 32'h00000000, 32'h0},
        '{16'h0168, RO, 32'h00000000, 32'h0},
        '{16'h016C, WO, 32'h00000000, 32'h0},
        '{16'h0170, WC, 32'h00000000, 32'h0},
        '{16'h0180, RW, 32'h00000000, 32'h0000000F},
        '{16'h0184, RW, 32'h00000000, 32'h0000000F},
        '{16'h0200, RW, 32'h00007F66, 32'h00017FFF},
        '{16'h0204, RW, 32'h05000380, 32'hFFFFFFFF},
        '{16'h0208, RW, 32'h00000480, 32'h00003FFF},
        '{16'h020C, RW, 32'h00080008, 32'h00FFFFFF},
        '{16'h0220, RW, 32'h00007F66, 32'h00017FFF},
        '{16'h0224, RW, 32'h05000380, 32'hFFFFFFFF},
        '{16'h0228, RW, 32'h00000480, 32'h00003FFF},
        '{16'h022C, RW, 32'h00080008, 32'h00FFFFFF},
        '{16'h0210, RW, 32'h01000000, 32'hFFFFFFFF},
        '{16'h0214, RW, 32'h04010000, 32'hFFFFFFFF},
        '{16'h0230, RW, 32'h01000000, 32'hFFFFFFFF},
        '{16'h0234, RW, 32'h04010000, 32'hFFFFFFFF}
    };
    for (int word = 0; word < NUM_CHANNELS / 32; word++) begin
      map.push_back('{16'(16'h0600 + 4 * word), RW, 32'h0, 32'hFFFFFFFF});
      map.push_back('{16'(16'h0680 + 4 * word), RW, 32'h0, 32'hFFFFFFFF});
    end
    for (int entry = 0; entry < 16; entry++) begin
      map.push_back('{16'(16'h0400 + 16 * entry), RW, 32'h0, 32'hFFFFFFFF});
      map.push_back('{16'(16'h0404 + 16 * entry), RW, 32'h0, 32'h0000FFFF});
      map.push_back('{16'(16'h0408 + 16 * entry), RW, 32'h0, 32'h00000FFF});
      map.push_back('{16'(16'h040C + 16 * entry), RW, 32'h0, 32'h8000FFFF});
    end
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                 clk = 1'b0;
  logic                 reset;
  logic          [15:0] s_axil_awaddr;
  logic                 s_axil_awvalid;
  logic                 s_axil_awready;
  logic          [31:0] s_axil_wdata;
  logic          [ 3:0] s_axil_wstrb;
  logic                 s_axil_wvalid;
  logic                 s_axil_wready;
  logic          [ 1:0] s_axil_bresp;
  logic                 s_axil_bvalid;
  logic                 s_axil_bready;
  logic          [15:0] s_axil_araddr;
  logic                 s_axil_arvalid;
  logic                 s_axil_arready;
  logic          [31:0] s_axil_rdata;
  logic          [ 1:0] s_axil_rresp;
  logic                 s_axil_rvalid;
  logic                 s_axil_rready;
  logic                 irq;

  cfg_network_t         cfg_network;
  binding_t             bindings         [BINDING_ENTRIES];
  cfg_reorder_t         cfg_reorder;
  cfg_search_t          cfg_search       [              2];
  cfg_memory_t          cfg_memory;
  cfg_output_t          cfg_output;
  logic                 commit_pending;
  block_t               commit_block;
  logic                 commit_new_epoch;
  logic                 current_bank;
  logic                 commit_passed;
  logic                 block_retired;
  beam_t                retired_beam;
  logic                 retired_bank;
  logic                 slot_valid;
  logic                 slot_ready;
  logic                 slot_bank;
  logic                 spectrum_valid;
  logic                 spectrum_ready;
  logic                 spectrum_last;
  beam_t                spectrum_beam;
  sample_index_t        spectrum_index;
  logic                 spectrum_epoch;
  logic                 spectrum_bank;
  logic                 rams_cleared;
  logic                 fatal_error;
  logic                 stage2_busy;
  logic                 dma_interrupt;
  logic          [31:0] ring_producer;
  logic          [31:0] ring_consumer;

  pmt_table_if plan_table ();
  pmt_table_if delay_table ();
  pmt_count_if count_port[10] ();
  pmt_log_if log_port[10] ();
  pmt_scrub_if scrub_port[7] ();

  always #5 clk = ~clk;

  pmt_csr dut (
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
      .irq             (irq),
      .cfg_network     (cfg_network),
      .bindings        (bindings),
      .cfg_reorder     (cfg_reorder),
      .cfg_search      (cfg_search),
      .cfg_memory      (cfg_memory),
      .cfg_output      (cfg_output),
      .commit_pending  (commit_pending),
      .commit_block    (commit_block),
      .commit_new_epoch(commit_new_epoch),
      .current_bank    (current_bank),
      .commit_passed   (commit_passed),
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
      .spectrum_bank   (spectrum_bank),
      .plan_table      (plan_table.loader),
      .delay_table     (delay_table.loader),
      .count_ing       (count_port[0].sink),
      .count_rob       (count_port[1].sink),
      .count_nrm       (count_port[2].sink),
      .count_mem       (count_port[3].sink),
      .count_sb1       (count_port[4].sink),
      .count_sb2       (count_port[5].sink),
      .count_box       (count_port[6].sink),
      .count_cnd       (count_port[7].sink),
      .count_coi       (count_port[8].sink),
      .count_dma       (count_port[9].sink),
      .log_ing         (log_port[0].sink),
      .log_rob         (log_port[1].sink),
      .log_nrm         (log_port[2].sink),
      .log_mem         (log_port[3].sink),
      .log_sb1         (log_port[4].sink),
      .log_sb2         (log_port[5].sink),
      .log_box         (log_port[6].sink),
      .log_cnd         (log_port[7].sink),
      .log_coi         (log_port[8].sink),
      .log_dma         (log_port[9].sink),
      .scrub_nrm       (scrub_port[0].requester),
      .scrub_rob       (scrub_port[1].requester),
      .scrub_sb1       (scrub_port[2].requester),
      .scrub_sb2       (scrub_port[3].requester),
      .scrub_box       (scrub_port[4].requester),
      .scrub_cnd       (scrub_port[5].requester),
      .scrub_coi       (scrub_port[6].requester),
      .coi_log_dropped (coi_log_dropped),
      .rams_cleared    (rams_cleared),
      .fatal_error     (fatal_error),
      .stage2_busy     (stage2_busy),
      .dma_interrupt   (dma_interrupt),
      .ring_producer   (ring_producer),
      .ring_consumer   (ring_consumer)
  );

  // ---------------------------------------------------------------------------
  // Unit-side stimulus state
  // ---------------------------------------------------------------------------
  logic             count_valid        [10];
  logic       [7:0] count_counter      [10];
  beam_t            count_beam         [10];
  logic             log_valid          [10];
  log_event_t       log_entry          [10];
  logic             log_ready          [10];
  logic             scrub_tick         [ 7];
  logic             scrub_corrected    [ 7];
  logic             scrub_uncorrectable[ 7];

  for (genvar port = 0; port < 10; port++) begin : g_ports
    assign count_port[port].valid     = count_valid[port];
    assign count_port[port].counter   = count_counter[port];
    assign count_port[port].beam      = count_beam[port];
    assign log_port[port].valid       = log_valid[port];
    assign log_port[port].event_entry = log_entry[port];
    assign log_ready[port]            = log_port[port].ready;
  end
  for (genvar port = 0; port < 7; port++) begin : g_scrub
    assign scrub_tick[port]               = scrub_port[port].tick;
    assign scrub_port[port].corrected     = pmt_pkg::scrub_count_t'(scrub_corrected[port]);
    assign scrub_port[port].uncorrectable = pmt_pkg::scrub_count_t'(scrub_uncorrectable[port]);
  end

  logic plan_busy;
  logic plan_error;
  logic delay_busy;
  logic delay_error;

  assign plan_table.bank_busy   = plan_busy;
  assign plan_table.load_error  = plan_error;
  assign plan_table.plan_cost   = 32'h0001_2345;
  assign delay_table.bank_busy  = delay_busy;
  assign delay_table.load_error = delay_error;
  assign delay_table.plan_cost  = 32'h0006_789A;

  int errors = 0;

  logic [1:0] coi_log_dropped = 2'b00;

  task automatic fail(input string message);
    $display("ERROR at %0t: %s", $time, message);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // AXI4-Lite driver with random backpressure
  // ---------------------------------------------------------------------------
  int max_delay = 3;

  task automatic axil_write(input logic [15:0] address, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [1:0] response);
    fork
      begin
        repeat ($urandom_range(0, max_delay)) @(negedge clk);
        s_axil_awaddr  = address;
        s_axil_awvalid = 1'b1;
        forever begin
          logic seen;
          #1 seen = s_axil_awready;
          @(negedge clk);
          if (seen) break;
        end
        s_axil_awvalid = 1'b0;
        s_axil_awaddr  = 16'hx;
      end
      begin
        repeat ($urandom_range(0, max_delay)) @(negedge clk);
        s_axil_wdata  = data;
        s_axil_wstrb  = strobe;
        s_axil_wvalid = 1'b1;
        forever begin
          logic seen;
          #1 seen = s_axil_wready;
          @(negedge clk);
          if (seen) break;
        end
        s_axil_wvalid = 1'b0;
        s_axil_wdata  = 32'hx;
      end
    join
    repeat ($urandom_range(0, max_delay)) @(negedge clk);
    s_axil_bready = 1'b1;
    forever begin
      logic seen;
      #1 seen = s_axil_bvalid;
      response = s_axil_bresp;
      @(negedge clk);
      if (seen) break;
    end
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [15:0] address, output logic [31:0] data,
                           output logic [1:0] response);
    repeat ($urandom_range(0, max_delay)) @(negedge clk);
    s_axil_araddr  = address;
    s_axil_arvalid = 1'b1;
    forever begin
      logic seen;
      #1 seen = s_axil_arready;
      @(negedge clk);
      if (seen) break;
    end
    s_axil_arvalid = 1'b0;
    repeat ($urandom_range(0, max_delay)) @(negedge clk);
    s_axil_rready = 1'b1;
    forever begin
      logic seen;
      #1 seen = s_axil_rvalid;
      data = s_axil_rdata;
      response = s_axil_rresp;
      @(negedge clk);
      if (seen) break;
    end
    s_axil_rready = 1'b0;
  endtask

  task automatic write_expect(input logic [15:0] address, input logic [31:0] data,
                              input logic [1:0] expected);
    logic [1:0] response;
    axil_write(address, data, 4'hF, response);
    if (response !== expected) begin
      fail($sformatf("write %h: response %0d, expected %0d", address, response, expected));
    end
  endtask

  task automatic read_expect(input logic [15:0] address, input logic [31:0] expected,
                             input logic [1:0] expected_response = OKAY);
    logic [31:0] data;
    logic [ 1:0] response;
    axil_read(address, data, response);
    if (data !== expected || response !== expected_response) begin
      fail($sformatf(
           "read %h: %h/%0d, expected %h/%0d", address, data, response, expected, expected_response
           ));
    end
  endtask

  task automatic read_value(input logic [15:0] address, output logic [31:0] data);
    logic [1:0] response;
    axil_read(address, data, response);
    if (response !== OKAY) fail($sformatf("read %h: response %0d", address, response));
  endtask

  // ---------------------------------------------------------------------------
  // Reset and idle state
  // ---------------------------------------------------------------------------
  task automatic idle_inputs();
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
    commit_passed  = 1'b0;
    block_retired  = 1'b0;
    retired_beam   = '0;
    retired_bank   = 1'b0;
    slot_valid     = 1'b0;
    slot_ready     = 1'b0;
    slot_bank      = 1'b0;
    spectrum_valid = 1'b0;
    spectrum_ready = 1'b0;
    spectrum_last  = 1'b0;
    spectrum_beam  = '0;
    spectrum_index = '0;
    spectrum_epoch = 1'b0;
    spectrum_bank  = 1'b0;
    rams_cleared   = 1'b1;
    fatal_error    = 1'b0;
    stage2_busy    = 1'b0;
    dma_interrupt  = 1'b0;
    ring_producer  = 32'h0;
    plan_busy      = 1'b0;
    plan_error     = 1'b0;
    delay_busy     = 1'b0;
    delay_error    = 1'b0;
    for (int port = 0; port < 10; port++) begin
      count_valid[port]   = 1'b0;
      count_counter[port] = '0;
      count_beam[port]    = '0;
      log_valid[port]     = 1'b0;
      log_entry[port]     = '0;
    end
    for (int port = 0; port < 7; port++) begin
      scrub_corrected[port]     = 1'b0;
      scrub_uncorrectable[port] = 1'b0;
    end
  endtask

  task automatic apply_reset(input int cycles = 4);
    @(negedge clk);
    reset = 1'b1;
    repeat (cycles) @(negedge clk);
    reset = 1'b0;
  endtask

  task automatic wait_counters_ready();
    logic [31:0] status;
    repeat (200) @(negedge clk);
    read_value(STATUS, status);
    if (!status[3]) fail("counters not ready after the clear time");
  endtask

  // ---------------------------------------------------------------------------
  // Counter model
  // ---------------------------------------------------------------------------
  int unsigned model_count[12][32][NUM_BEAMS];

  function automatic logic [31:0] index_of(input int unit, input int id, input int beam);
    return (32'(unit) << 16) | (32'(id) << 8) | 32'(beam);
  endfunction

  task automatic read_counter(input int unit, input int id, input int beam,
                              output logic [31:0] value);
    write_expect(COUNTER_INDEX, index_of(unit, id, beam), OKAY);
    read_value(COUNTER_DATA, value);
  endtask

  // ---------------------------------------------------------------------------
  // Test: reset values, access types, strobes and decode
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] lane_mask(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  task automatic test_register_map();
    logic [15:0] unmapped[10] = '{
        16'h0018,
        16'h004C,
        16'h0094,
        16'h0218,
        16'h023C,
        16'h0500,
        16'h7FFC,
        16'h0190,
        16'h0620,
        16'h06A0
    };
    logic [31:0] value;
    logic [31:0] old_value;
    logic [1:0] response;

    // Reset values
    foreach (map[i]) begin
      if (map[i].access == WO) begin
        read_expect(map[i].offset, 32'h0);
      end else begin
        read_expect(map[i].offset, map[i].reset_value);
      end
    end
    read_value(STATUS, value);
    if (value !== 32'h0000_0108) fail($sformatf("STATUS after clear %h", value));
    read_expect(PLAN_COST, 32'h0001_2345);
    read_expect(DELAY_COST, 32'h0006_789A);

    // Read-write fields with random strobes
    for (int pass = 0; pass < 3; pass++) begin
      foreach (map[i]) begin
        logic [31:0] data;
        logic [ 3:0] strobe;
        if (map[i].access != RW) continue;
        // Bank 0 is the current bank and refuses writes
        if (map[i].offset >= BANK0 && map[i].offset < BANK1) continue;
        if (map[i].offset >= MASK0 && map[i].offset < MASK1) continue;
        read_value(map[i].offset, old_value);
        data   = $urandom();
        strobe = 4'($urandom());
        axil_write(map[i].offset, data, strobe, response);
        if (response !== OKAY) fail($sformatf("write %h refused", map[i].offset));
        value = (old_value & ~(lane_mask(strobe) & map[i].writable)) |
            (data & lane_mask(strobe) & map[i].writable);
        read_expect(map[i].offset, value);
      end
    end

    // Read-only registers ignore writes
    foreach (map[i]) begin
      if (map[i].access != RO || map[i].offset == IRQ_PENDING) continue;
      read_value(map[i].offset, old_value);
      write_expect(map[i].offset, 32'hFFFF_FFFF, OKAY);
      read_expect(map[i].offset, old_value);
    end

    // Unmapped addresses
    foreach (unmapped[i]) begin
      read_expect(unmapped[i], 32'h0, DECERR);
      write_expect(unmapped[i], 32'h1234_5678, DECERR);
    end

    // Byte address bits 1:0 are ignored
    write_expect(SCRATCH | 16'h3, 32'hCAFE_F00D, OKAY);
    read_expect(SCRATCH | 16'h1, 32'hCAFE_F00D);
  endtask

  // ---------------------------------------------------------------------------
  // Test: configuration outputs follow their registers at once
  // ---------------------------------------------------------------------------
  task automatic test_config_outputs();
    write_expect(16'h0080, 32'h3344_5566, OKAY);
    write_expect(16'h0084, 32'h0000_1122, OKAY);
    write_expect(16'h0088, 32'hC0A8_0102, OKAY);
    write_expect(16'h008C, 32'h0000_1F90, OKAY);
    write_expect(16'h0090, 32'h0000_0123, OKAY);
    @(negedge clk);
    if (cfg_network.station_mac !== 48'h1122_3344_5566 || cfg_network.station_ip !== 32'hC0A8_0102 ||
        cfg_network.udp_port !== 16'h1F90 || cfg_network.port_vid !== 12'h123) begin
      fail("network settings not on the outputs");
    end
    write_expect(BINDING0 + 16'h50, 32'hAABB_CCDD, OKAY);
    write_expect(BINDING0 + 16'h54, 32'h0000_EEFF, OKAY);
    write_expect(BINDING0 + 16'h58, 32'h0000_0005, OKAY);
    write_expect(BINDING0 + 16'h5C, 32'h8000_0301, OKAY);
    @(negedge clk);
    if (bindings[5].source_mac !== 48'hEEFF_AABB_CCDD || bindings[5].vid !== 12'h5 ||
        bindings[5].beam_first !== 8'd1 || bindings[5].beam_last !== 8'd3 ||
        bindings[5].valid !== 1'b1 || bindings[4].valid !== 1'b0) begin
      fail("binding 5 not on the outputs");
    end
    write_expect(16'h0120, 32'h1234_567F, OKAY);
    write_expect(16'h0124, 32'h0000_00AB, OKAY);
    write_expect(16'h0128, 32'd64, OKAY);
    write_expect(RING_CONSUMER, 32'd17, OKAY);
    @(negedge clk);
    if (cfg_output.ring_base !== 64'h0000_00AB_1234_5660 || cfg_output.ring_entries !== 32'd64 ||
        ring_consumer !== 32'd17) begin
      fail("ring settings not on the outputs");
    end
    ring_producer = 32'd9;
    read_expect(RING_PRODUCER, 32'd9);
    write_expect(MASK1 + 16'h4, 32'h8000_0001, OKAY);
    write_expect(MASK0 + 16'h4, 32'h8000_0001, SLVERR);
    write_expect(BANK1 + 16'h10, 32'h0123_4567, OKAY);
    write_expect(BANK1 + 16'h14, 32'h0400_FF00, OKAY);
    @(negedge clk);
    if (cfg_search[1].normalize.channel_mask[63:32] !== 32'h8000_0001 ||
        cfg_search[1].normalize.channel_mask[31:0] !== 32'h0 ||
        cfg_search[0].normalize.channel_mask[63:32] !== 32'h0 ||
        cfg_search[1].normalize.initial_variance !== 32'h0123_4567 ||
        cfg_search[1].detect.mean_reset !== 16'hFF00 ||
        cfg_search[1].detect.variance_reset !== 16'h0400) begin
      fail("channel mask or bank fields not on the outputs");
    end
    write_expect(16'h00D0, 32'h0000_3040, OKAY);
    @(negedge clk);
    if (cfg_memory.subband_ring_blocks !== 8'h40 || cfg_memory.max_delay_blocks !== 8'h30) begin
      fail("ring geometry not on the outputs");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test: interrupts
  // ---------------------------------------------------------------------------
  task automatic test_interrupts();
    logic [31:0] value;
    write_expect(IRQ_STATUS, 32'hFF, OKAY);
    read_expect(IRQ_STATUS, 32'h0);
    write_expect(IRQ_ENABLE, 32'h0, OKAY);

    // Force, pending and the output
    write_expect(IRQ_FORCE, 32'h10, OKAY);
    read_expect(IRQ_STATUS, 32'h10);
    read_expect(IRQ_PENDING, 32'h0);
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) fail("irq high while disabled");
    write_expect(IRQ_ENABLE, 32'h10, OKAY);
    repeat (2) @(negedge clk);
    if (irq !== 1'b1) fail("irq low with a pending enabled bit");
    read_expect(IRQ_PENDING, 32'h10);

    // Clear with a zero strobe on the lane does nothing
    begin
      logic [1:0] response;
      axil_write(IRQ_STATUS, 32'h10, 4'b1110, response);
    end
    read_expect(IRQ_STATUS, 32'h10);
    write_expect(IRQ_STATUS, 32'h10, OKAY);
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) fail("irq stays high after clear");

    // Records request from pmt_dma
    @(negedge clk);
    dma_interrupt = 1'b1;
    @(negedge clk);
    dma_interrupt = 1'b0;
    read_expect(IRQ_STATUS, 32'h01);
    write_expect(IRQ_STATUS, 32'h01, OKAY);

    // Fatal stays set while its input is high
    fatal_error = 1'b1;
    repeat (2) @(negedge clk);
    write_expect(IRQ_STATUS, 32'h08, OKAY);
    read_value(IRQ_STATUS, value);
    if (value[3] !== 1'b1) fail("FATAL cleared while its input is high");
    read_value(STATUS, value);
    if (value[0] !== 1'b1) fail("STATUS.FATAL low");
    fatal_error = 1'b0;
    @(negedge clk);
    write_expect(IRQ_STATUS, 32'h08, OKAY);
    read_expect(IRQ_STATUS, 32'h00);
    write_expect(IRQ_ENABLE, 32'h0, OKAY);
  endtask

  // ---------------------------------------------------------------------------
  // Test: banks, commit and rejected writes
  // ---------------------------------------------------------------------------
  task automatic retire(input int beam, input logic bank);
    @(negedge clk);
    block_retired = 1'b1;
    retired_beam  = beam_t'(beam);
    retired_bank  = bank;
    @(negedge clk);
    block_retired = 1'b0;
  endtask

  task automatic pass_slot(input logic bank);
    @(negedge clk);
    slot_valid = 1'b1;
    slot_ready = 1'b1;
    slot_bank  = bank;
    @(negedge clk);
    slot_valid = 1'b0;
    slot_ready = 1'b0;
  endtask

  task automatic pass_spectrum(input int beam, input int index, input logic epoch_start,
                               input logic bank);
    @(negedge clk);
    spectrum_valid = 1'b1;
    spectrum_ready = 1'b1;
    spectrum_last  = 1'b1;
    spectrum_beam  = beam_t'(beam);
    spectrum_index = sample_index_t'(index);
    spectrum_epoch = epoch_start;
    spectrum_bank  = bank;
    @(negedge clk);
    spectrum_valid = 1'b0;
    spectrum_ready = 1'b0;
    spectrum_last  = 1'b0;
  endtask

  // One slot that reaches pmt_mem as a whole beam-block
  task automatic enter_block(input int beam, input logic bank);
    pass_slot(bank);
    pass_spectrum(beam, 31, 1'b1, bank);
  endtask

  // Slots and their spectra for indices first to last of one beam
  task automatic pass_spectra(input int beam, input int first, input int last,
                              input logic epoch_start, input logic bank);
    for (int index = first; index <= last; index++) begin
      pass_slot(bank);
      pass_spectrum(beam, index, epoch_start && index == first, bank);
    end
  endtask

  task automatic test_commit();
    logic [31:0] value;
    logic [31:0] rejected_writes;
    write_expect(IRQ_STATUS, 32'hFF, OKAY);

    // Current bank refuses writes, the other bank takes them
    write_expect(BANK0 + 16'h4, 32'h0400_0300, SLVERR);
    read_expect(BANK0 + 16'h4, 32'h0500_0380);
    read_expect(IRQ_STATUS, 32'h82);
    write_expect(BANK1 + 16'h4, 32'h0600_0280, OKAY);
    if (cfg_search[1].detect.candidate_threshold !== 16'sh0280 ||
        cfg_search[0].detect.candidate_threshold !== 16'sh0380) begin
      fail("bank outputs wrong after bank write");
    end

    // Start a commit
    write_expect(COMMIT_BLOCK, 32'h0000_0123, OKAY);
    write_expect(COMMIT_CONTROL, 32'h3, OKAY);
    @(negedge clk);
    if (commit_pending !== 1'b1 || commit_block !== block_t'(32'h123) || commit_new_epoch !== 1'b1 ||
        current_bank !== 1'b0) begin
      fail("commit outputs wrong");
    end
    read_expect(COMMIT_CONTROL, 32'h3);

    // While pending: second commit and bank writes are refused
    write_expect(COMMIT_CONTROL, 32'h1, SLVERR);
    write_expect(BANK1 + 16'h8, 32'h0000_0111, SLVERR);
    write_expect(PLAN_WINDOW, 32'h0000_0111, SLVERR);

    // Beam-blocks stamped before the flip: one of bank 0 and one of bank 1 on
    // every beam. A slot of bank 0 then waits at the pmt_rob port behind them,
    // as after a resynchronization below COMMIT_BLOCK.
    enter_block(0, 1'b0);
    for (int beam = 0; beam < NUM_BEAMS; beam++) enter_block(beam, 1'b1);
    @(negedge clk);
    slot_valid = 1'b1;
    slot_bank  = 1'b0;

    // The commit lands
    @(negedge clk);
    commit_passed = 1'b1;
    @(negedge clk);
    commit_passed = 1'b0;
    if (commit_pending !== 1'b0 || current_bank !== 1'b1) fail("commit did not land");
    if (plan_table.active_bank !== 1'b1 || plan_table.write_bank !== 1'b0) begin
      fail("table banks did not follow the commit");
    end
    read_expect(COMMIT_CONTROL, 32'h6);
    read_value(IRQ_STATUS, value);
    if (value[4] !== 1'b1) fail("COMMIT interrupt not set");

    // Every beam retiring a beam-block of bank 1 does not free bank 0, which
    // the waiting slot still uses
    read_value(STATUS, value);
    if (value[9] !== 1'b1) fail("STATUS.BANK_BUSY low after the flip");
    write_expect(BANK0 + 16'h8, 32'h0000_0333, SLVERR);
    write_expect(MASK0, 32'h1, SLVERR);
    write_expect(COMMIT_CONTROL, 32'h1, SLVERR);
    retire(0, 1'b0);
    for (int beam = 0; beam < NUM_BEAMS; beam++) retire(beam, 1'b1);
    repeat (5) @(negedge clk);
    read_value(STATUS, value);
    if (value[9] !== 1'b1) fail("STATUS.BANK_BUSY low with a slot of bank 0 waiting");
    write_expect(PLAN_WINDOW + 16'h10, 32'h5, SLVERR);

    // The waiting slot goes through as a beam-block of its own, and bank 0 is
    // free once that beam-block retires
    slot_ready = 1'b1;
    @(negedge clk);
    slot_valid = 1'b0;
    slot_ready = 1'b0;
    pass_spectrum(1, 31, 1'b1, 1'b0);
    repeat (5) @(negedge clk);
    read_value(STATUS, value);
    if (value[9] !== 1'b1) fail("STATUS.BANK_BUSY low with a beam-block of bank 0 in flight");
    write_expect(BANK0 + 16'h8, 32'h0000_0333, SLVERR);
    retire(1, 1'b0);
    repeat (2) @(negedge clk);
    read_value(STATUS, value);
    if (value[9] !== 1'b0) fail("STATUS.BANK_BUSY still set after bank 0 drained");

    // Bank 1 is now current, bank 0 takes writes unless a table bank is busy
    write_expect(BANK1 + 16'h4, 32'h0, SLVERR);
    plan_busy = 1'b1;
    write_expect(BANK0 + 16'h8, 32'h0000_0222, SLVERR);
    write_expect(COMMIT_CONTROL, 32'h1, SLVERR);
    write_expect(PLAN_WINDOW + 16'h10, 32'h5, SLVERR);
    read_value(STATUS, value);
    if (value[4] !== 1'b1 || value[2] !== 1'b1) fail("STATUS busy or bank wrong");
    plan_busy = 1'b0;
    write_expect(BANK0 + 16'h8, 32'h0000_0222, OKAY);
    read_expect(BANK0 + 16'h8, 32'h0000_0222);

    // A commit without a new epoch back to bank 0. Nothing of bank 1 is in
    // flight, so the lock ends just after the flip.
    write_expect(COMMIT_CONTROL, 32'h1, OKAY);
    if (commit_new_epoch !== 1'b0) fail("NEW_EPOCH not taken from the write");
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      enter_block(beam, 1'b0);
      retire(beam, 1'b0);
    end
    read_value(STATUS, value);
    if (value[9] !== 1'b1) fail("STATUS.BANK_BUSY low before the flip");
    repeat (3) @(negedge clk);
    commit_passed = 1'b1;
    @(negedge clk);
    commit_passed = 1'b0;
    if (current_bank !== 1'b0) fail("second commit did not land");
    repeat (2) @(negedge clk);
    read_value(STATUS, value);
    if (value[9] !== 1'b0) fail("STATUS.BANK_BUSY set after a flip with bank 1 drained");

    // Rejections counted: eleven writes (one channel mask word earlier) and three commits
    read_counter(11, 0, 0, rejected_writes);
    if (rejected_writes !== 32'd11)
      fail($sformatf("WRITE_REJECTED %0d, expected 11", rejected_writes));
    read_counter(11, 1, 0, value);
    if (value !== 32'd3) fail($sformatf("COMMIT_REJECTED %0d, expected 3", value));
    read_counter(11, 19, 0, value);
    if (value !== 32'd2) fail($sformatf("COMMIT_DONE %0d, expected 2", value));
  endtask

  // ---------------------------------------------------------------------------
  // Test: lock of the old bank while the stream is stopped
  // ---------------------------------------------------------------------------
  task automatic expect_bank_busy(input logic expected, input string message);
    logic [31:0] value;
    read_value(STATUS, value);
    if (value[9] !== expected) fail(message);
  endtask

  task automatic flip_commit();
    @(negedge clk);
    commit_passed = 1'b1;
    @(negedge clk);
    commit_passed = 1'b0;
  endtask

  task automatic test_bank_lock();
    logic [31:0] value;
    write_expect(BANK1 + 16'h8, 32'h0000_0140, OKAY);
    write_expect(COMMIT_BLOCK, 32'h0000_0100, OKAY);
    write_expect(COMMIT_CONTROL, 32'h1, OKAY);

    // Nothing in flight, but the lock holds until the flip
    repeat (20) @(negedge clk);
    expect_bank_busy(1'b1, "BANK_BUSY low before the flip");

    // Bank 0 in flight at the flip: an open beam-block on beam 0 with one more
    // slot inside pmt_nrm, and a slot waiting at the pmt_rob port
    pass_slot(1'b0);
    pass_slot(1'b0);
    pass_spectrum(0, 0, 1'b0, 1'b0);
    @(negedge clk);
    slot_valid = 1'b1;
    slot_bank  = 1'b0;
    flip_commit();
    if (current_bank !== 1'b1) fail("commit did not land");
    repeat (20) @(negedge clk);
    expect_bank_busy(1'b1, "BANK_BUSY low with bank 0 in flight");
    write_expect(BANK0 + 16'h8, 32'h0000_0150, SLVERR);

    // The second slot joins the open beam-block and the waiting one is taken
    pass_spectrum(0, 1, 1'b0, 1'b0);
    slot_ready = 1'b1;
    @(negedge clk);
    slot_valid = 1'b0;
    slot_ready = 1'b0;
    repeat (20) @(negedge clk);
    expect_bank_busy(1'b1, "BANK_BUSY low with a bank 0 slot inside pmt_nrm");

    // The waiting slot opens a beam-block on beam 1, which a new epoch of
    // bank 1 cuts short, so it never reaches stage 1
    pass_spectrum(1, 0, 1'b0, 1'b0);
    pass_slot(1'b1);
    pass_spectrum(1, 0, 1'b1, 1'b1);
    repeat (20) @(negedge clk);
    expect_bank_busy(1'b1, "BANK_BUSY low with a bank 0 beam-block before pmt_mem");

    // The beam-block on beam 0 is completed and passes pmt_mem, and the bank
    // stays locked while it is in the stages behind
    pass_spectra(0, 2, 31, 1'b0, 1'b0);
    repeat (20) @(negedge clk);
    expect_bank_busy(1'b1, "BANK_BUSY low with a bank 0 beam-block before pmt_cnd");
    write_expect(BANK0 + 16'h8, 32'h0000_0150, SLVERR);

    // The last beam-block of bank 0 retires, and the lock ends two edges after
    // the retirement is sampled, although no beam has retired one of bank 1
    @(negedge clk);
    block_retired = 1'b1;
    retired_beam  = beam_t'(0);
    retired_bank  = 1'b0;
    @(negedge clk);
    block_retired = 1'b0;
    if (dut.bank_locked !== 1'b1) fail("lock ended with the retirement");
    @(negedge clk);
    if (dut.bank_locked !== 1'b1) fail("lock ended one edge after the retirement");
    @(negedge clk);
    if (dut.bank_locked !== 1'b0) fail("lock still set two edges after the retirement");

    // A slot arriving as the lock ends carries bank 1 and leaves it clear
    pass_slot(1'b1);
    repeat (5) @(negedge clk);
    expect_bank_busy(1'b0, "BANK_BUSY set by a slot of the current bank");
    write_expect(BANK0 + 16'h8, 32'h0000_0150, OKAY);
    write_expect(PLAN_PAGE, 32'h0, OKAY);
    write_expect(PLAN_WINDOW, 32'h0000_0777, OKAY);
    read_expect(BANK0 + 16'h8, 32'h0000_0150);

    // The next commit back to bank 0 waits for bank 1 to drain in turn: the
    // beam-block on beam 1 and the slot that arrived last
    write_expect(COMMIT_CONTROL, 32'h1, OKAY);
    expect_bank_busy(1'b1, "BANK_BUSY low after the second commit");
    flip_commit();
    if (current_bank !== 1'b0) fail("second commit did not land");
    repeat (20) @(negedge clk);
    expect_bank_busy(1'b1, "BANK_BUSY low with bank 1 in flight");
    pass_spectra(1, 1, 31, 1'b0, 1'b1);
    retire(1, 1'b1);
    pass_spectrum(2, 0, 1'b0, 1'b1);
    repeat (20) @(negedge clk);
    expect_bank_busy(1'b1, "BANK_BUSY low with a bank 1 beam-block on beam 2");
    pass_spectra(2, 1, 31, 1'b0, 1'b1);
    repeat (20) @(negedge clk);
    expect_bank_busy(1'b1, "BANK_BUSY low with a bank 1 beam-block before pmt_cnd");
    retire(2, 1'b1);
    repeat (4) @(negedge clk);
    expect_bank_busy(1'b0, "BANK_BUSY set after bank 1 drained");
    write_expect(BANK1 + 16'h8, 32'h0000_0160, OKAY);
    read_counter(11, 19, 0, value);
    if (value !== 32'd2) fail($sformatf("COMMIT_DONE %0d, expected 2", value));
  endtask

  // ---------------------------------------------------------------------------
  // Test: table windows
  // ---------------------------------------------------------------------------
  typedef struct {
    logic        bank;
    logic [15:0] address;
    logic [31:0] data;
  } table_write_t;

  table_write_t plan_seen [$];
  table_write_t delay_seen[$];

  always @(negedge clk) begin
    if (!reset && plan_table.write_valid === 1'b1) begin
      plan_seen.push_back('{plan_table.write_bank, plan_table.write_address, plan_table.write_data
                          });
    end
    if (!reset && delay_table.write_valid === 1'b1) begin
      delay_seen.push_back('{delay_table.write_bank, delay_table.write_address,
                           delay_table.write_data});
    end
  end

  task automatic test_tables();
    logic [1:0] response;
    logic [31:0] value;
    table_write_t expected_plan[$];
    table_write_t expected_delay[$];
    plan_seen.delete();
    delay_seen.delete();

    write_expect(PLAN_PAGE, 32'h3, OKAY);
    write_expect(DELAY_PAGE, 32'hA, OKAY);
    for (int i = 0; i < 20; i++) begin
      logic [11:0] word;
      logic [31:0] data;
      word = 12'($urandom());
      data = $urandom();
      if (i % 2 == 0) begin
        write_expect(PLAN_WINDOW + {word, 2'b00}, data, OKAY);
        expected_plan.push_back('{1'b1, {4'h3, word}, data});
      end else begin
        write_expect(DELAY_WINDOW + {word, 2'b00}, data, OKAY);
        expected_delay.push_back('{1'b1, {4'hA, word}, data});
      end
    end

    // Partial strobes are refused
    axil_write(PLAN_WINDOW + 16'h20, 32'h1, 4'b0111, response);
    if (response !== SLVERR) fail("partial window write accepted");
    axil_write(DELAY_WINDOW + 16'h20, 32'h1, 4'b1110, response);
    if (response !== SLVERR) fail("partial window write accepted");

    // A busy delay table refuses only its own window
    delay_busy = 1'b1;
    write_expect(DELAY_WINDOW + 16'h40, 32'h77, SLVERR);
    write_expect(PLAN_WINDOW + 16'h40, 32'h78, OKAY);
    expected_plan.push_back('{1'b1, {4'h3, 12'h010}, 32'h78});
    delay_busy = 1'b0;
    read_expect(PLAN_WINDOW + 16'h40, 32'h0);

    repeat (3) @(negedge clk);
    if (plan_seen.size() != expected_plan.size() || delay_seen.size() != expected_delay.size()) begin
      fail($sformatf(
           "table writes %0d/%0d, expected %0d/%0d",
           plan_seen.size(),
           delay_seen.size(),
           expected_plan.size(),
           expected_delay.size()
           ));
    end else begin
      foreach (plan_seen[i]) if (plan_seen[i] != expected_plan[i]) fail("plan write differs");
      foreach (delay_seen[i]) if (delay_seen[i] != expected_delay[i]) fail("delay write differs");
    end

    // Load error rise: interrupt, counter and log entry
    write_expect(IRQ_STATUS, 32'hFF, OKAY);
    while (1) begin
      read_value(LOG_STATUS, value);
      if (value == 0) break;
      write_expect(LOG_POP, 32'h0, OKAY);
    end
    @(negedge clk);
    plan_error = 1'b1;
    repeat (5) @(negedge clk);
    read_value(IRQ_STATUS, value);
    if (value[5] !== 1'b1) fail("TABLE_ERROR not set");
    read_value(STATUS, value);
    if (value[6] !== 1'b1) fail("STATUS.PLAN_ERROR not set");
    read_expect(LOG_HEAD, 32'h800B_0300);
    read_expect(LOG_INFO, 32'h0);
    write_expect(LOG_POP, 32'h0, OKAY);
    read_expect(LOG_HEAD, 32'h0);
    read_counter(11, 2, 0, value);
    if (value !== 32'd1) fail("PLAN_LOAD_ERROR count");
    plan_error = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Test: measurement and scrub pacing
  // ---------------------------------------------------------------------------
  task automatic test_measure_scrub();
    logic [31:0] cycles;
    int busy_driven = 0;
    int ticks = 0;
    int last_tick = -1;
    int period = -1;

    write_expect(MEASURE_CONTROL, 32'h3, OKAY);
    for (int cycle = 0; cycle < 300; cycle++) begin
      @(negedge clk);
      stage2_busy = ($urandom_range(0, 9) < 7);
      if (stage2_busy) busy_driven++;
    end
    @(negedge clk);
    stage2_busy = 1'b0;
    write_expect(MEASURE_CONTROL, 32'h0, OKAY);
    read_expect(MEASURE_BUSY, 32'(busy_driven));
    read_value(MEASURE_CYCLES, cycles);
    if (cycles < 301 || cycles > 340) fail($sformatf("MEASURE_CYCLES %0d", cycles));
    read_expect(MEASURE_CYCLES, cycles);
    write_expect(MEASURE_CONTROL, 32'h2, OKAY);
    read_expect(MEASURE_BUSY, 32'h0);
    read_expect(MEASURE_CYCLES, 32'h0);
    write_expect(MEASURE_CONTROL, 32'h1, OKAY);

    write_expect(SCRUB_INTERVAL, 32'd10, OKAY);
    for (int cycle = 0; cycle < 100; cycle++) begin
      @(negedge clk);
      if (scrub_tick[2]) begin
        if (last_tick >= 0) period = cycle - last_tick;
        last_tick = cycle;
        ticks++;
      end
    end
    if (period != 10 || ticks < 9) fail($sformatf("scrub period %0d ticks %0d", period, ticks));

    // Shortest interval: a tick in every cycle
    write_expect(SCRUB_INTERVAL, 32'd1, OKAY);
    repeat (2) @(negedge clk);
    ticks = 0;
    for (int cycle = 0; cycle < 50; cycle++) begin
      @(negedge clk);
      if (scrub_tick[2]) ticks++;
    end
    if (ticks != 50) fail($sformatf("%0d scrub ticks in 50 cycles at an interval of 1", ticks));

    // Interval 0: scrubbing off
    write_expect(SCRUB_INTERVAL, 32'd0, OKAY);
    repeat (2) @(negedge clk);
    ticks = 0;
    for (int cycle = 0; cycle < 100; cycle++) begin
      @(negedge clk);
      if (scrub_tick[2]) ticks++;
    end
    if (ticks != 0) fail($sformatf("%0d scrub ticks with scrubbing off", ticks));
  endtask

  // ---------------------------------------------------------------------------
  // Test: READY after the RAM clears, window refusal and scrub hold
  // ---------------------------------------------------------------------------
  task automatic test_ready();
    logic [31:0] value;
    int ticks = 0;
    rams_cleared = 1'b0;
    apply_reset();
    wait_counters_ready();
    read_value(STATUS, value);
    if (value[8] !== 1'b0) fail("STATUS.READY set before the units have cleared");
    write_expect(SCRUB_INTERVAL, 32'd4, OKAY);
    write_expect(PLAN_WINDOW + 16'h8, 32'h1, SLVERR);
    write_expect(DELAY_WINDOW + 16'h8, 32'h1, SLVERR);
    for (int cycle = 0; cycle < 100; cycle++) begin
      @(negedge clk);
      if (scrub_tick[0]) ticks++;
    end
    if (ticks != 0) fail($sformatf("%0d scrub ticks before READY", ticks));
    rams_cleared = 1'b1;
    repeat (2) @(negedge clk);
    read_value(STATUS, value);
    if (value[8] !== 1'b1) fail("STATUS.READY low after the units have cleared");
    for (int cycle = 0; cycle < 100; cycle++) begin
      @(negedge clk);
      if (scrub_tick[0]) ticks++;
    end
    if (ticks < 20) fail($sformatf("%0d scrub ticks after READY", ticks));
    write_expect(PLAN_WINDOW + 16'h8, 32'h1, OKAY);
    read_counter(11, 0, 0, value);
    if (value !== 32'd2) fail($sformatf("WRITE_REJECTED %0d before READY, expected 2", value));
  endtask

  // ---------------------------------------------------------------------------
  // Test: reset in mid-access and an access right after it
  // ---------------------------------------------------------------------------
  task automatic test_reset_mid_access();
    logic [31:0] data;
    write_expect(SCRATCH, 32'h5555_AAAA, OKAY);
    write_expect(16'h00A0, 32'h0000_0040, OKAY);

    // Address and data presented, reset before the response is taken
    @(negedge clk);
    s_axil_awaddr  = SCRATCH;
    s_axil_awvalid = 1'b1;
    s_axil_wdata   = 32'h1111_2222;
    s_axil_wstrb   = 4'hF;
    s_axil_wvalid  = 1'b1;
    s_axil_araddr  = SCRATCH;
    s_axil_arvalid = 1'b1;
    @(negedge clk);
    reset = 1'b1;
    @(negedge clk);
    #1;
    if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid) begin
      fail("AXI-Lite handshakes open during reset");
    end
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    @(negedge clk);
    reset = 1'b0;

    // Read in the first cycle after reset
    s_axil_araddr = 16'h00A0;
    s_axil_arvalid = 1'b1;
    s_axil_rready = 1'b1;
    #1;
    if (!s_axil_arready) fail("arready low in the first cycle after reset");
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (!s_axil_rvalid) @(negedge clk);
    if (s_axil_rdata !== 32'h80 || s_axil_rresp !== OKAY) fail("ROB_MAX_JUMP not back to reset");
    @(negedge clk);
    s_axil_rready = 1'b0;
    read_expect(SCRATCH, 32'h0);
    if (cfg_reorder.max_jump !== 16'd128 || commit_pending !== 1'b0) fail("outputs not reset");
  endtask

  // ---------------------------------------------------------------------------
  // Test: counters with simultaneous increments
  // ---------------------------------------------------------------------------
  int unit_of_port[10] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10};
  bit traffic_on = 0;
  int hot_port = -1;
  int hot_id;
  int hot_beam;
  int single_port = -1;
  int single_id;
  int single_beam;

  // Every port draws an increment most cycles; ids and beams are kept few so that
  // the same counter often repeats in consecutive cycles.
  always @(negedge clk) begin
    for (int port = 0; port < 10; port++) begin
      if (traffic_on && !reset) begin
        if (port == hot_port) begin
          count_valid[port]   = 1'b1;
          count_counter[port] = 8'(hot_id);
          count_beam[port]    = beam_t'(hot_beam);
        end else begin
          count_valid[port] = $urandom_range(0, 3) != 0;
          count_counter[port] =
              8'($urandom_range(0, 3) == 0 ? $urandom_range(0, 31) : $urandom_range(0, 2));
          count_beam[port] = beam_t'($urandom_range(0, NUM_BEAMS - 1));
        end
        if (count_valid[port]) begin
          model_count[unit_of_port[port]][count_counter[port]][count_beam[port]]++;
        end
      end else if (port == single_port) begin
        count_valid[port]   = 1'b1;
        count_counter[port] = 8'(single_id);
        count_beam[port]    = beam_t'(single_beam);
        model_count[unit_of_port[port]][single_id][single_beam]++;
        single_port = -1;
      end else begin
        count_valid[port] = 1'b0;
      end
    end
  end

  task automatic check_all_counters(input int unit_count);
    logic [31:0] value;
    write_expect(COUNTER_INDEX, 32'h8001_0000, OKAY);
    for (int unit = 1; unit <= unit_count; unit++) begin
      for (int id = 0; id < 32; id++) begin
        for (int beam = 0; beam < NUM_BEAMS; beam++) begin
          read_value(COUNTER_DATA, value);
          if (value !== model_count[unit][id][beam]) begin
            fail($sformatf(
                 "counter %0d/%0d/%0d = %0d, expected %0d",
                 unit,
                 id,
                 beam,
                 value,
                 model_count[unit][id][beam]
                 ));
          end
        end
      end
    end
  endtask

  task automatic test_counters();
    logic [31:0] value;
    logic [31:0] previous;
    logic [31:0] lost;

    // Increments during the clear after reset are counted or reported lost
    apply_reset();
    traffic_on = 1;
    repeat (40) @(negedge clk);
    traffic_on = 0;
    wait_counters_ready();
    read_value(COUNTER_LOST, lost);
    begin
      longint total;
      longint seen;
      total = 0;
      seen  = 0;
      for (int unit = 1; unit <= 10; unit++) begin
        for (int id = 0; id < 32; id++) begin
          for (int beam = 0; beam < NUM_BEAMS; beam++) begin
            total += model_count[unit][id][beam];
          end
        end
      end
      write_expect(COUNTER_INDEX, 32'h8001_0000, OKAY);
      for (int i = 0; i < 10 * 32 * NUM_BEAMS; i++) begin
        read_value(COUNTER_DATA, value);
        seen += value;
      end
      if (seen + lost != total)
        fail($sformatf("clear window: %0d counted + %0d lost != %0d", seen, lost, total));
      if (lost == 0) fail("no increment met the clear, the window was not exercised");
    end

    // Exact counts after random traffic on every port at once
    apply_reset();
    for (int unit = 0; unit < 12; unit++)
      for (int id = 0; id < 32; id++)
        for (int beam = 0; beam < NUM_BEAMS; beam++) model_count[unit][id][beam] = 0;
    wait_counters_ready();
    traffic_on = 1;
    repeat (3000) @(negedge clk);
    traffic_on = 0;
    repeat (5) @(negedge clk);
    check_all_counters(10);
    read_expect(COUNTER_LOST, 32'h0);

    // Reads that meet increments of the same counter every cycle
    hot_port = 6;
    hot_id = 1;
    hot_beam = NUM_BEAMS - 1;
    traffic_on = 1;
    previous = 0;
    write_expect(COUNTER_INDEX, index_of(7, hot_id, hot_beam), OKAY);
    for (int i = 0; i < 20; i++) begin
      int unsigned low;
      low = model_count[7][hot_id][hot_beam];
      read_value(COUNTER_DATA, value);
      if (value < low || value > model_count[7][hot_id][hot_beam] || value <= previous) begin
        fail($sformatf(
             "hot read %0d outside [%0d, %0d] or not rising",
             value,
             low,
             model_count[7][hot_id][hot_beam]
             ));
      end
      previous = value;
    end

    // A read of another counter of a unit that increments every cycle waits, then
    // completes once the port idles
    write_expect(COUNTER_INDEX, index_of(7, 5, 0), OKAY);
    fork
      read_value(COUNTER_DATA, value);
      begin
        repeat (30) @(negedge clk);
        traffic_on = 0;
        hot_port   = -1;
      end
    join
    repeat (5) @(negedge clk);
    if (value !== model_count[7][5][0]) fail("read of an idle counter behind a hot port");
    check_all_counters(10);

    // Index checks
    write_expect(COUNTER_INDEX, index_of(12, 0, 0), OKAY);
    read_expect(COUNTER_DATA, 32'h0, SLVERR);
    write_expect(COUNTER_INDEX, index_of(0, 0, 0), OKAY);
    read_expect(COUNTER_DATA, 32'h0, SLVERR);
    write_expect(COUNTER_INDEX, index_of(3, 4, NUM_BEAMS), OKAY);
    read_expect(COUNTER_DATA, 32'h0, SLVERR);

    // Auto increment wraps from unit 11 id 31 to unit 1
    write_expect(COUNTER_INDEX, 32'h8000_0000 | index_of(11, 31, NUM_BEAMS - 1), OKAY);
    read_value(COUNTER_DATA, value);
    read_expect(COUNTER_INDEX, 32'h8000_0000 | index_of(1, 0, 0));

    test_counter_errors();
  endtask

  // ---------------------------------------------------------------------------
  // Test: counter words with single and double bit errors
  // ---------------------------------------------------------------------------
  // Bits are flipped in the RAM of unit 1's bank; word address = id x beams + beam.
  task automatic flip_counter_bits(input int id, input int beam, input int first, input int second);
    int address;
    address = id * NUM_BEAMS + beam;
    dut.u_counters.g_bank[0].u_bank.u_ram.u_ram.storage[address][first] =
        ~dut.u_counters.g_bank[0].u_bank.u_ram.u_ram.storage[address][first];
    if (second >= 0) begin
      dut.u_counters.g_bank[0].u_bank.u_ram.u_ram.storage[address][second] =
          ~dut.u_counters.g_bank[0].u_bank.u_ram.u_ram.storage[address][second];
    end
  endtask

  task automatic test_counter_errors();
    logic [31:0] value;
    write_expect(IRQ_STATUS, 32'hFF, OKAY);
    while (1) begin
      read_value(LOG_STATUS, value);
      if (value == 0) break;
      write_expect(LOG_POP, 32'h0, OKAY);
    end

    // A single-bit error is corrected on read and written back
    @(negedge clk);
    flip_counter_bits(2, 1, 5, -1);
    read_counter(1, 2, 1, value);
    if (value !== model_count[1][2][1]) fail("corrected counter read");
    read_counter(1, 2, 1, value);
    if (value !== model_count[1][2][1]) fail("counter after write-back");

    // A double-bit error restarts the word: the read fails and the word reads 0
    @(negedge clk);
    flip_counter_bits(2, 1, 3, 17);
    write_expect(COUNTER_INDEX, index_of(1, 2, 1), OKAY);
    read_expect(COUNTER_DATA, 32'h0, SLVERR);
    model_count[1][2][1] = 0;
    read_expect(COUNTER_DATA, 32'h0);
    read_value(IRQ_STATUS, value);
    if (value[6] !== 1'b1) fail("ECC interrupt after a restarted counter");
    read_expect(LOG_HEAD, 32'h800B_0500);
    read_expect(LOG_INFO, index_of(1, 2, 1));
    write_expect(LOG_POP, 32'h0, OKAY);

    // An increment that meets a double-bit error writes 1
    @(negedge clk);
    flip_counter_bits(3, 0, 0, 30);
    single_id   = 3;
    single_beam = 0;
    single_port = 0;
    repeat (5) @(negedge clk);
    model_count[1][3][0] = 1;
    read_counter(1, 3, 0, value);
    if (value !== 32'd1) fail($sformatf("restarted counter %0d, expected 1", value));
    read_counter(11, 18, 0, value);
    if (value !== 32'd2) fail($sformatf("COUNTER_RESTARTED %0d, expected 2", value));
  endtask

  // ---------------------------------------------------------------------------
  // Test: error log, arbitration and overflow
  // ---------------------------------------------------------------------------
  log_event_t log_queue[10][$];
  log_event_t log_sent[10][$];

  bit log_taken[10];

  always @(posedge clk) begin
    for (int port = 0; port < 10; port++) begin
      if (log_valid[port] && log_ready[port]) log_taken[port] = 1;
    end
  end

  always @(negedge clk) begin
    for (int port = 0; port < 10; port++) begin
      if (reset) begin
        log_valid[port] = 1'b0;
        log_taken[port] = 0;
      end else begin
        if (log_taken[port]) begin
          log_taken[port] = 0;
          log_sent[port].push_back(log_entry[port]);
          void'(log_queue[port].pop_front());
          log_valid[port] = 1'b0;
        end
        if (log_queue[port].size() != 0 && (log_valid[port] || $urandom_range(0, 1))) begin
          log_valid[port] = 1'b1;
          log_entry[port] = log_queue[port][0];
        end
      end
    end
  end

  task automatic read_log_entry(output log_event_t entry, output logic valid);
    logic [31:0] head;
    logic [31:0] info;
    read_value(LOG_HEAD, head);
    read_value(LOG_INFO, info);
    valid = head[31];
    entry.unit = unit_id_t'(head[19:16]);
    entry.code = head[15:8];
    entry.beam = head[7:0];
    entry.info = info;
    if (valid) write_expect(LOG_POP, 32'h0, OKAY);
  endtask

  task automatic test_log();
    logic [31:0] value;
    int total = 0;
    int expected_overflow;
    int popped = 0;
    int next_of_port[10];
    log_event_t entry;
    logic valid;

    write_expect(IRQ_STATUS, 32'hFF, OKAY);

    // 60 entries offered by ten ports at once; 32 fit
    for (int port = 0; port < 10; port++) begin
      for (int i = 0; i < 6; i++) begin
        log_event_t event_entry;
        event_entry.unit = unit_id_t'(port + 1);
        event_entry.code = 8'(i + 1);
        event_entry.beam = 8'($urandom_range(0, NUM_BEAMS - 1));
        event_entry.info = $urandom();
        log_queue[port].push_back(event_entry);
        total++;
      end
    end
    repeat (200) @(negedge clk);
    for (int port = 0; port < 10; port++) begin
      if (log_queue[port].size() != 0) fail($sformatf("log port %0d not drained", port));
    end
    expected_overflow = total - 32;
    read_expect(LOG_STATUS, 32'd32);
    read_expect(LOG_OVERFLOW, 32'(expected_overflow));
    read_value(IRQ_STATUS, value);
    if (value[2:1] !== 2'b11) fail("LOG and LOG_OVERFLOW interrupts not set");

    // Every entry read back is one that was sent, each port in its own order
    for (int port = 0; port < 10; port++) next_of_port[port] = 0;
    while (1) begin
      read_log_entry(entry, valid);
      if (!valid) break;
      popped++;
      begin
        int port;
        bit found;
        port  = int'(entry.unit) - 1;
        found = 0;
        if (port >= 0 && port < 10) begin
          while (next_of_port[port] < log_sent[port].size()) begin
            if (log_sent[port][next_of_port[port]] == entry) begin
              found = 1;
              next_of_port[port]++;
              break;
            end
            next_of_port[port]++;
          end
        end
        if (!found) fail($sformatf("log entry %p not sent or out of order", entry));
      end
    end
    if (popped != 32) fail($sformatf("%0d entries popped, expected 32", popped));

    write_expect(LOG_OVERFLOW, 32'h0, OKAY);
    read_expect(LOG_OVERFLOW, 32'h0);

    // Entries that pmt_coi dropped before its port count as overflow
    write_expect(IRQ_STATUS, 32'hFF, OKAY);
    @(negedge clk);
    coi_log_dropped = 2'd3;
    @(negedge clk);
    coi_log_dropped = 2'd1;
    @(negedge clk);
    coi_log_dropped = 2'd0;
    read_expect(LOG_OVERFLOW, 32'd4);
    read_value(IRQ_STATUS, value);
    if (value[2] !== 1'b1) fail("LOG_OVERFLOW interrupt not set by a coi drop");
    write_expect(LOG_OVERFLOW, 32'h0, OKAY);

    // Own entries: a rejected write logs its address
    write_expect(BANK0, 32'h0, SLVERR);
    repeat (3) @(negedge clk);
    read_expect(LOG_HEAD, 32'h800B_0100);
    read_expect(LOG_INFO, 32'(BANK0));
    write_expect(LOG_POP, 32'h0, OKAY);

    // Double-bit scrub reports from two ports merge into one mask
    @(negedge clk);
    scrub_uncorrectable[1] = 1'b1;
    scrub_uncorrectable[4] = 1'b1;
    scrub_corrected[0]     = 1'b1;
    @(negedge clk);
    scrub_uncorrectable[1] = 1'b0;
    scrub_uncorrectable[4] = 1'b0;
    scrub_corrected[0]     = 1'b0;
    repeat (3) @(negedge clk);
    read_expect(LOG_HEAD, 32'h800B_0400);
    read_expect(LOG_INFO, 32'h12);
    write_expect(LOG_POP, 32'h0, OKAY);
    read_value(IRQ_STATUS, value);
    if (value[6] !== 1'b1) fail("ECC interrupt not set");
    read_counter(11, 4, 0, value);
    if (value !== 32'd1) fail("ECC_CORRECTED nrm count");
    read_counter(11, 12, 0, value);
    if (value !== 32'd1) fail("ECC_UNCORRECTABLE rob count");
    read_counter(11, 15, 0, value);
    if (value !== 32'd1) fail("ECC_UNCORRECTABLE box count");

    test_log_errors();
  endtask

  // Errors placed in the log RAM behind the two entries held in flops: one bit
  // is corrected, and two bits count as a double-bit report of the register block
  task automatic flip_log_bit(input int address, input int bit_index);
    dut.u_log.u_fifo.u_ram.u_ram.storage[address][bit_index] =
        ~dut.u_log.u_fifo.u_ram.u_ram.storage[address][bit_index];
  endtask

  task automatic test_log_errors();
    log_event_t        sent    [4];
    log_event_t        entry;
    logic              valid;
    logic       [31:0] value;
    int                address;

    write_expect(SCRUB_INTERVAL, 32'h0, OKAY);
    write_expect(IRQ_STATUS, 32'hFF, OKAY);
    for (int i = 0; i < 4; i++) begin
      sent[i] = '{unit: unit_id_t'(3), code: 8'(8'h20 + i), beam: 8'h0, info: 32'h1000 + i};
      log_queue[2].push_back(sent[i]);
    end
    repeat (40) @(negedge clk);
    read_expect(LOG_STATUS, 32'd4);
    if (dut.u_log.u_fifo.stored !== 6'd2) fail("log entries not in the RAM as planned");
    address = int'(dut.u_log.u_fifo.read_pointer);
    flip_log_bit(address, 3);
    flip_log_bit((address + 1) % 32, 5);
    flip_log_bit((address + 1) % 32, 9);

    for (int i = 0; i < 3; i++) begin
      read_log_entry(entry, valid);
      if (!valid || entry !== sent[i]) fail($sformatf("log entry %0d wrong after a RAM error", i));
    end
    read_log_entry(entry, valid);
    if (!valid) fail("log entry with a double-bit error missing");
    repeat (5) @(negedge clk);
    read_value(IRQ_STATUS, value);
    if (value[6] !== 1'b1) fail("ECC interrupt not set by a log RAM error");
    read_counter(11, 10, 0, value);
    if (value !== 32'd0) fail("ECC_CORRECTED csr count after a corrected log read");
    read_counter(11, 17, 0, value);
    if (value !== 32'd1) fail("ECC_UNCORRECTABLE csr count after a log RAM error");
    read_expect(LOG_HEAD, 32'h800B_0400);
    read_expect(LOG_INFO, 32'h40);
    write_expect(LOG_POP, 32'h0, OKAY);
    write_expect(SCRUB_INTERVAL, 32'h400, OKAY);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string test_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    reset = 1'b1;
    idle_inputs();
    repeat (5) @(negedge clk);
    reset = 1'b0;
    wait_counters_ready();

    case (test_name)
      "regs": begin
        test_register_map();
        apply_reset();
        wait_counters_ready();
        test_config_outputs();
        test_interrupts();
        test_commit();
        test_tables();
        test_measure_scrub();
        max_delay = 0;
        ring_producer = 32'h0;
        apply_reset();
        wait_counters_ready();
        test_register_map();
        max_delay = 3;
        test_reset_mid_access();
        test_ready();
      end
      "bank_lock": test_bank_lock();
      "counters": test_counters();
      "log": test_log();
      default: fail({"unknown test ", test_name});
    endcase

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

  // The longest case ends at 329 us (csr_counters)
  initial begin
    #1ms;
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule
