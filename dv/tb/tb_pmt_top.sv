// =============================================================================
// tb_pmt_top.sv : end-to-end testbench of pmt_top
// =============================================================================

module tb_pmt_top #(
    parameter bit ENABLE_COINCIDENCE = 1'b1,
    parameter bit ENABLE_ZERO_DM = 1'b1
);
  import pmt_pkg::*;
  import pmt_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Clocks: 400 MHz core, 390.625 MHz MAC stream, in the default 1 ps unit
  // ---------------------------------------------------------------------------
  localparam int CORE_HALF_PERIOD = 1250;
  localparam int MAC_HALF_PERIOD = 1280;

  logic clk = 1'b0;
  logic mac_clk = 1'b0;

  always #(CORE_HALF_PERIOD) clk = ~clk;
  always #(MAC_HALF_PERIOD) mac_clk = ~mac_clk;

  // ---------------------------------------------------------------------------
  // Buses
  // ---------------------------------------------------------------------------
  pmt_tb_mac_if mac_bus (.clk(mac_clk));
  pmt_tb_axil_if axil_bus (.clk(clk));
  pmt_tb_host_if host_bus (.clk(clk));
  pmt_tb_trigger_if trigger_bus (.clk(clk));

  logic reset_n;
  logic mac_reset_n;

  assign reset_n              = axil_bus.reset_n;
  assign mac_reset_n          = mac_bus.reset_n;
  assign mac_bus.core_reset_n = axil_bus.reset_n;
  assign host_bus.reset_n     = axil_bus.reset_n;
  assign trigger_bus.reset_n  = axil_bus.reset_n;

  // DRAM port between the design and the LPDDR5 model
  logic [    DRAM_ID_W-1:0] dram_awid;
  logic [  DRAM_ADDR_W-1:0] dram_awaddr;
  logic [              7:0] dram_awlen;
  logic [              2:0] dram_awsize;
  logic [              1:0] dram_awburst;
  logic                     dram_awvalid;
  logic                     dram_awready;
  logic [  DRAM_DATA_W-1:0] dram_wdata;
  logic [DRAM_DATA_W/8-1:0] dram_wstrb;
  logic                     dram_wlast;
  logic                     dram_wvalid;
  logic                     dram_wready;
  logic [    DRAM_ID_W-1:0] dram_bid;
  logic [              1:0] dram_bresp;
  logic                     dram_bvalid;
  logic                     dram_bready;
  logic [    DRAM_ID_W-1:0] dram_arid;
  logic [  DRAM_ADDR_W-1:0] dram_araddr;
  logic [              7:0] dram_arlen;
  logic [              2:0] dram_arsize;
  logic [              1:0] dram_arburst;
  logic                     dram_arvalid;
  logic                     dram_arready;
  logic [    DRAM_ID_W-1:0] dram_rid;
  logic [  DRAM_DATA_W-1:0] dram_rdata;
  logic [              1:0] dram_rresp;
  logic                     dram_rlast;
  logic                     dram_rvalid;
  logic                     dram_rready;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  pmt_top #(
      .ENABLE_COINCIDENCE(ENABLE_COINCIDENCE),
      .ENABLE_ZERO_DM    (ENABLE_ZERO_DM)
  ) dut (
      .mac_clk              (mac_clk),
      .mac_reset_n          (mac_reset_n),
      .s_axis_mac_tvalid    (mac_bus.tvalid),
      .s_axis_mac_tready    (mac_bus.tready),
      .s_axis_mac_tdata     (mac_bus.tdata),
      .s_axis_mac_tkeep     (mac_bus.tkeep),
      .s_axis_mac_tlast     (mac_bus.tlast),
      .s_axis_mac_tuser     (mac_bus.tuser),
      .clk                  (clk),
      .reset_n              (reset_n),
      .m_axi_dram_awid      (dram_awid),
      .m_axi_dram_awaddr    (dram_awaddr),
      .m_axi_dram_awlen     (dram_awlen),
      .m_axi_dram_awsize    (dram_awsize),
      .m_axi_dram_awburst   (dram_awburst),
      .m_axi_dram_awvalid   (dram_awvalid),
      .m_axi_dram_awready   (dram_awready),
      .m_axi_dram_wdata     (dram_wdata),
      .m_axi_dram_wstrb     (dram_wstrb),
      .m_axi_dram_wlast     (dram_wlast),
      .m_axi_dram_wvalid    (dram_wvalid),
      .m_axi_dram_wready    (dram_wready),
      .m_axi_dram_bid       (dram_bid),
      .m_axi_dram_bresp     (dram_bresp),
      .m_axi_dram_bvalid    (dram_bvalid),
      .m_axi_dram_bready    (dram_bready),
      .m_axi_dram_arid      (dram_arid),
      .m_axi_dram_araddr    (dram_araddr),
      .m_axi_dram_arlen     (dram_arlen),
      .m_axi_dram_arsize    (dram_arsize),
      .m_axi_dram_arburst   (dram_arburst),
      .m_axi_dram_arvalid   (dram_arvalid),
      .m_axi_dram_arready   (dram_arready),
      .m_axi_dram_rid       (dram_rid),
      .m_axi_dram_rdata     (dram_rdata),
      .m_axi_dram_rresp     (dram_rresp),
      .m_axi_dram_rlast     (dram_rlast),
      .m_axi_dram_rvalid    (dram_rvalid),
      .m_axi_dram_rready    (dram_rready),
      .m_axi_host_awaddr    (host_bus.awaddr),
      .m_axi_host_awlen     (host_bus.awlen),
      .m_axi_host_awsize    (host_bus.awsize),
      .m_axi_host_awburst   (host_bus.awburst),
      .m_axi_host_awvalid   (host_bus.awvalid),
      .m_axi_host_awready   (host_bus.awready),
      .m_axi_host_wdata     (host_bus.wdata),
      .m_axi_host_wstrb     (host_bus.wstrb),
      .m_axi_host_wlast     (host_bus.wlast),
      .m_axi_host_wvalid    (host_bus.wvalid),
      .m_axi_host_wready    (host_bus.wready),
      .m_axi_host_bresp     (host_bus.bresp),
      .m_axi_host_bvalid    (host_bus.bvalid),
      .m_axi_host_bready    (host_bus.bready),
      .m_axis_trigger_tvalid(trigger_bus.tvalid),
      .m_axis_trigger_tready(trigger_bus.tready),
      .m_axis_trigger_tdata (trigger_bus.tdata),
      .m_axis_trigger_tlast (trigger_bus.tlast),
      .s_axil_awaddr        (axil_bus.awaddr),
      .s_axil_awvalid       (axil_bus.awvalid),
      .s_axil_awready       (axil_bus.awready),
      .s_axil_wdata         (axil_bus.wdata),
      .s_axil_wstrb         (axil_bus.wstrb),
      .s_axil_wvalid        (axil_bus.wvalid),
      .s_axil_wready        (axil_bus.wready),
      .s_axil_bresp         (axil_bus.bresp),
      .s_axil_bvalid        (axil_bus.bvalid),
      .s_axil_bready        (axil_bus.bready),
      .s_axil_araddr        (axil_bus.araddr),
      .s_axil_arvalid       (axil_bus.arvalid),
      .s_axil_arready       (axil_bus.arready),
      .s_axil_rdata         (axil_bus.rdata),
      .s_axil_rresp         (axil_bus.rresp),
      .s_axil_rvalid        (axil_bus.rvalid),
      .s_axil_rready        (axil_bus.rready),
      .irq                  (axil_bus.irq)
  );

  // ---------------------------------------------------------------------------
  // LPDDR5 model: 200 ns read latency, random stalls from +lpddr5_stall
  // ---------------------------------------------------------------------------
  pmt_lpddr5_model #(
      .DATA_W(DRAM_DATA_W),
      .ADDR_W(DRAM_ADDR_W),
      .ID_W  (DRAM_ID_W)
  ) dram (
      .clk    (clk),
      .aresetn(reset_n),
      .awid   (dram_awid),
      .awaddr (dram_awaddr),
      .awlen  (dram_awlen),
      .awsize (dram_awsize),
      .awburst(dram_awburst),
      .awvalid(dram_awvalid),
      .awready(dram_awready),
      .wdata  (dram_wdata),
      .wstrb  (dram_wstrb),
      .wlast  (dram_wlast),
      .wvalid (dram_wvalid),
      .wready (dram_wready),
      .bid    (dram_bid),
      .bresp  (dram_bresp),
      .bvalid (dram_bvalid),
      .bready (dram_bready),
      .arid   (dram_arid),
      .araddr (dram_araddr),
      .arlen  (dram_arlen),
      .arsize (dram_arsize),
      .arburst(dram_arburst),
      .arvalid(dram_arvalid),
      .arready(dram_arready),
      .rid    (dram_rid),
      .rdata  (dram_rdata),
      .rresp  (dram_rresp),
      .rlast  (dram_rlast),
      .rvalid (dram_rvalid),
      .rready (dram_rready)
  );

  // ---------------------------------------------------------------------------
  // Port checks across the core reset
  // ---------------------------------------------------------------------------
  // A registered output can only fall at the first edge that samples the
  // reset, so each check starts one cycle into the reset.
  logic in_core_reset;

  always @(posedge clk) in_core_reset <= !reset_n;

  a_registers_quiet_in_reset :
  assert property (@(posedge clk) (!reset_n && in_core_reset) |->
      !axil_bus.awready && !axil_bus.wready && !axil_bus.arready && !axil_bus.bvalid && !axil_bus.rvalid)
  else
    pmt_tb_log::error_repeated("assertion",
                               "register port ready or response high during the core reset");

  a_dram_quiet_in_reset :
  assert property (@(posedge clk) (!reset_n && in_core_reset) |->
      !dram_awvalid && !dram_wvalid && !dram_arvalid)
  else pmt_tb_log::error_repeated("assertion", "DRAM request valid during the core reset");

  // bready and rready may fall for short waits outside reset (Interface
  // Specification, DRAM layout and ring protocol), so only reset is checked
  a_dram_ready_low_in_reset :
  assert property (@(posedge clk) (!reset_n && in_core_reset) |-> !dram_bready && !dram_rready)
  else
    pmt_tb_log::error_repeated("assertion",
                               "m_axi_dram_bready or rready high during the core reset");

  a_host_quiet_in_reset :
  assert property (@(posedge clk) (!reset_n && in_core_reset) |-> !host_bus.awvalid && !host_bus.wvalid)
  else pmt_tb_log::error_repeated("assertion", "host write valid during the core reset");

  a_trigger_quiet_in_reset :
  assert property (@(posedge clk) (!reset_n && in_core_reset) |-> !trigger_bus.tvalid)
  else pmt_tb_log::error_repeated("assertion", "m_axis_trigger_tvalid high during the core reset");

  // A trigger beat, once offered, waits unchanged for TREADY
  a_trigger_beat_held :
  assert property (@(posedge clk) disable iff (!reset_n)
      trigger_bus.tvalid && !trigger_bus.tready |=>
      trigger_bus.tvalid && $stable(
      trigger_bus.tdata
  ) && $stable(
      trigger_bus.tlast
  ))
  else pmt_tb_log::error_repeated("assertion", "trigger beat changed or withdrawn before TREADY");

  // Without the coincidence unit the trigger port stays idle
  if (!ENABLE_COINCIDENCE) begin : g_no_coincidence
    a_trigger_idle :
    assert property (@(posedge clk) (reset_n && !in_core_reset) |-> !trigger_bus.tvalid)
    else pmt_tb_log::error_repeated("assertion", "m_axis_trigger_tvalid is high");
  end

  a_irq_known :
  assert property (@(posedge clk) reset_n |-> !$isunknown(axil_bus.irq))
  else pmt_tb_log::error_repeated("assertion", "irq is unknown outside reset");

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  longint unsigned cycles = 0;
  longint unsigned max_cycles = 4000000;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == max_cycles) begin
      $display("TEST FAILED: watchdog, %0d core cycles without an end", cycles);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Trigger latency, measured when the latency test names its packets
  // ---------------------------------------------------------------------------
  pmt_tb_env env;
  longint unsigned frames_done;

  always @(posedge clk) frames_done <= env == null ? 0 : longint'(env.mac.frames_done);

  pmt_tb_latency latency (
      .clk           (clk),
      .reset_n       (reset_n),
      .frames_done   (frames_done),
      .arvalid       (dram_arvalid),
      .arready       (dram_arready),
      .araddr        (dram_araddr),
      .trigger_tvalid(trigger_bus.tvalid),
      .trigger_tready(trigger_bus.tready),
      .trigger_tlast (trigger_bus.tlast)
  );

  // ---------------------------------------------------------------------------
  // Beam-block queue of pmt_coi
  // ---------------------------------------------------------------------------
  // The hook waits until exactly one descriptor sits in the RAM and that
  // descriptor is of block +descriptor_block, then corrupts that word only.
  // The block is read back from the SECDED codeword (59 data bits, 7 check
  // bits and the overall parity), because descriptors of the block before
  // can still be waiting when the stream is held.
  localparam int BLOCK_QUEUE_WAIT = 60000;
  localparam int QUEUE_DATA_BITS = 59;
  localparam int QUEUE_CODE_BITS = 67;

  bit          block_queue_request = 1'b0;
  int unsigned block_queue_bits;

  function automatic logic [QUEUE_DATA_BITS-1:0] queue_data(logic [QUEUE_CODE_BITS-1:0] codeword);
    logic [QUEUE_DATA_BITS-1:0] data = '0;
    int                         index = 0;
    for (int position = 1; position < QUEUE_CODE_BITS; position++) begin
      if ((position & (position - 1)) != 0) begin
        data[index] = codeword[position-1];
        index++;
      end
    end
    return data;
  endfunction

  if (ENABLE_COINCIDENCE) begin : g_block_queue_errors
    always @(posedge clk) begin
      if (block_queue_request) begin
        automatic int unsigned                       waited = 0;
        automatic int                                word;
        automatic int unsigned                       target;
        automatic logic        [QUEUE_DATA_BITS-1:0] stored;

        if (!$value$plusargs("descriptor_block=%d", target)) begin
          pmt_tb_log::error("inject", "+descriptor_block is missing");
        end else begin
          do begin
            @(posedge clk);
            waited++;
            word = int'(dut.g_coincidence.u_coi.u_decide.u_group_queue.ram_read_address);
            stored = queue_data(
                dut.g_coincidence.u_coi.u_decide.u_group_queue.u_ram.u_ram.storage[word]);
          end while (!(dut.g_coincidence.u_coi.u_decide.u_group_queue.ram_count == 1 &&
                       stored[58:32] == 27'(target)) && waited < BLOCK_QUEUE_WAIT);
          if (waited >= BLOCK_QUEUE_WAIT) begin
            pmt_tb_log::error("inject", $sformatf(
                              "no lone descriptor of block %0d in the beam-block queue RAM", target
                              ));
          end else begin
            dut.g_coincidence.u_coi.u_decide.u_group_queue.u_ram.u_ram.storage[word][0] =
                ~dut.g_coincidence.u_coi.u_decide.u_group_queue.u_ram.u_ram.storage[word][0];
            if (block_queue_bits > 1) begin
              dut.g_coincidence.u_coi.u_decide.u_group_queue.u_ram.u_ram.storage[word][1] =
                  ~dut.g_coincidence.u_coi.u_decide.u_group_queue.u_ram.u_ram.storage[word][1];
            end
            pmt_tb_log::note("inject", $sformatf(
                             "beam-block queue word %0d (block %0d) corrupted after %0d cycles",
                             word,
                             target,
                             waited
                             ));
          end
        end
        block_queue_request = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Errors written into RAM storage on request of the environment
  // ---------------------------------------------------------------------------
  // Every word of the named RAM gets its low BITS codeword bits inverted.
  // The RAM paths are those of the reduced-size design.
  `define PMT_TB_FLIP(STORAGE) \
    foreach (STORAGE[word]) begin \
      STORAGE[word][0] = ~STORAGE[word][0]; \
      if (bits > 1) STORAGE[word][1] = ~STORAGE[word][1]; \
    end

  task automatic inject(string ram, int unsigned bits);
    case (ram)
      "nrm_statistics": begin
        `PMT_TB_FLIP(dut.u_nrm.u_stats.u_ram.u_ram.storage)
      end
      "box_history": begin
        `PMT_TB_FLIP(dut.u_box.u_history.u_history_ram.u_ram.storage)
      end
      "box_statistics": begin
        `PMT_TB_FLIP(dut.u_box.u_history.u_statistics_ram.u_ram.storage)
      end
      "coi_block_queue": begin
        if (!ENABLE_COINCIDENCE) begin
          pmt_tb_log::error("inject", "no beam-block queue without the coincidence unit");
        end else begin
          block_queue_bits    = bits;
          block_queue_request = 1'b1;
          wait (!block_queue_request);
        end
      end
      default: pmt_tb_log::error("inject", $sformatf("unknown RAM %s", ram));
    endcase
  endtask

  always @(posedge clk) begin
    if (env != null && env.inject_pending) begin
      inject(env.inject_ram, env.inject_bits);
      env.inject_pending = 1'b0;
    end
  end


  initial begin
    string       test = "stream";
    string       case_a = "";
    string       case_b = "";
    int unsigned seed = 1;
    int unsigned heavy = 0;
    int unsigned cut_frame = 1000;
    int unsigned cut_beat = 12;
    int unsigned quiet = 150000;
    int unsigned measure_frame = 0;
    int          truncated_count = -1;
    int          truncated_info = -1;
    int          trigger_ready = -1;
    int unsigned trigger_stall = 0;
    int unsigned nonzero_unit = 0;
    int unsigned nonzero_id = 0;
    int unsigned ring_drops = 0;

    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("case=%s", case_a));
    void'($value$plusargs("case_b=%s", case_b));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("heavy=%d", heavy));
    void'($value$plusargs("cut_frame=%d", cut_frame));
    void'($value$plusargs("cut_beat=%d", cut_beat));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("quiet_cycles=%d", quiet));
    void'($value$plusargs("truncated_count=%d", truncated_count));
    void'($value$plusargs("truncated_info=%d", truncated_info));
    void'($value$plusargs("trigger_ready=%d", trigger_ready));
    void'($value$plusargs("trigger_stall=%d", trigger_stall));
    void'($value$plusargs("nonzero_unit=%d", nonzero_unit));
    void'($value$plusargs("nonzero_id=%d", nonzero_id));
    void'($value$plusargs("ring_drops=%d", ring_drops));
    void'($value$plusargs("measure_frame=%d", measure_frame));

    mac_bus.reset_n       = 1'b0;
    axil_bus.reset_n      = 1'b0;
    mac_bus.tvalid        = 1'b0;

    env                   = new(mac_bus, axil_bus, host_bus, trigger_bus);
    env.quiet_limit       = quiet;
    env.truncated_count   = truncated_count;
    env.truncated_info    = truncated_info;
    env.nonzero_unit      = nonzero_unit;
    env.nonzero_id        = nonzero_id;
    env.built_coincidence = ENABLE_COINCIDENCE;
    env.built_zero_dm     = ENABLE_ZERO_DM;
    env.setup(seed, heavy != 0);
    if (trigger_ready >= 0) env.trigger.ready_percent = trigger_ready;
    env.trigger.stalled = trigger_stall != 0;
    env.scoreboard.allow_drops = ring_drops != 0;
    env.start();
    env.reset_both(16);
    env.check_id();

    case (test)
      "stream": begin
        env.load_case(case_a);
        env.finish_traffic("run");
      end

      // Full load, measured once the subband ring has filled
      "throughput": begin
        env.load_case(case_a);
        env.measure_load(measure_frame);
        env.finish_traffic("run");
      end

      // MAC reset in mid-frame; the expected records leave that frame out
      "reset_mac": begin
        env.load_case(case_a);
        env.wait_frame(cut_frame, cut_beat);
        env.mac_reset(12);
        env.finish_traffic("run");
      end

      // Core reset in mid-frame; a second case runs on the fresh core
      "reset_core": begin
        env.load_case(case_a);
        env.wait_frame(cut_frame, cut_beat);
        env.mac.hold = 1'b1;
        env.core_reset(24);
        env.scoreboard.finish("before the core reset", 1'b1);
        env.trigger.finish("before the core reset", 1'b1);
        env.wait_frame_start();
        env.load_case(case_b);
        env.finish_traffic("after the core reset");
      end

      // Stream at the full-load pace, then the trigger latency
      "latency": begin
        env.load_case(case_a);
        env.finish_traffic("run");
        latency.report();
      end

      // Core reset with a trigger message half sent; a second case runs on
      // the fresh core and its messages start again at sequence 0
      "reset_trigger": begin
        env.load_case(case_a);
        env.trigger.hold_mid_message(2);
        env.mac.hold = 1'b1;
        env.core_reset(24);
        env.scoreboard.finish("before the core reset", 1'b1);
        env.trigger.finish("before the core reset", 1'b1);
        if (env.trigger.cut_messages != 1) begin
          pmt_tb_log::error(
              "test", $sformatf(
              "the core reset cut %0d trigger messages, expected one", env.trigger.cut_messages));
        end
        env.trigger.stalled = 1'b0;
        env.wait_frame_start();
        env.load_case(case_b);
        env.finish_traffic("after the core reset");
      end

      default: pmt_tb_log::error("test", $sformatf("unknown test %s", test));
    endcase

    env.report();
    if (dram.address_faults_hit != dram.address_faults.size()) begin
      pmt_tb_log::error("test", $sformatf(
                        "%0d of %0d DRAM faults of the case found their burst",
                        dram.address_faults_hit,
                        dram.address_faults.size()
                        ));
    end
    pmt_tb_log::summary();
    if (pmt_tb_log::errors == 0 && env.scoreboard.matched > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      if (pmt_tb_log::errors == 0) $display("TEST FAILED: no record was matched");
      else $display("TEST FAILED: %0d errors", pmt_tb_log::errors);
      $fatal(1, "test failed");
    end
  end
endmodule
