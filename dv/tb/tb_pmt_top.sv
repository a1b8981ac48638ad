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

  // +mac_at_core_rate runs the MAC clock on the core clock's edges, which saves
  // about a fifth of a run's CPU. The case generator then paces the frames at
  // that rate, and the MAC reset cases keep the real ratio. Both delays are
  // constants, because a delay held in a variable makes Verilator schedule
  // for a possible #0 in every time step.
  initial begin
    if ($test$plusargs("mac_at_core_rate")) forever #(CORE_HALF_PERIOD) mac_clk = ~mac_clk;
    else forever #(MAC_HALF_PERIOD) mac_clk = ~mac_clk;
  end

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

  `include "pmt_tb_coverage.svh"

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

  // Paths into the units are left out of a netlist run
`ifndef PMT_TB_NETLIST

  // ---------------------------------------------------------------------------
  // RAMs of pmt_coi
  // ---------------------------------------------------------------------------
  // coi_map corrupts map word WORD at once. The other requests wait until
  // exactly one descriptor sits in the beam-block queue RAM and that
  // descriptor is of block +descriptor_block, then corrupt that descriptor
  // (coi_block_queue), map word WORD (coi_map_waiting), chain table word
  // WORD (coi_chain_waiting) or the record queue word written last
  // (coi_record_queue). The block is read back from the SECDED codeword (59
  // data bits, 7 check bits and the overall parity), because descriptors of
  // the block before can still be waiting when the stream is held.
  localparam int BLOCK_QUEUE_WAIT = 60000;
  localparam int QUEUE_DATA_BITS = 59;
  localparam int QUEUE_CODE_BITS = 67;

  bit          block_queue_request = 1'b0;
  int unsigned block_queue_bits;
  string       coi_fault_ram;
  int          coi_fault_word;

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
    task automatic flip_map_word(int word);
      dut.g_coincidence.u_coi.u_map.u_ram.u_ram.storage[word][0] =
          ~dut.g_coincidence.u_coi.u_map.u_ram.u_ram.storage[word][0];
      if (block_queue_bits > 1) begin
        dut.g_coincidence.u_coi.u_map.u_ram.u_ram.storage[word][1] =
            ~dut.g_coincidence.u_coi.u_map.u_ram.u_ram.storage[word][1];
      end
      pmt_tb_log::note("inject", $sformatf("coincidence map word %0d corrupted", word));
    endtask

    always @(posedge clk) begin
      if (block_queue_request && coi_fault_ram == "coi_map") begin
        flip_map_word(coi_fault_word);
        block_queue_request = 1'b0;
      end else if (block_queue_request) begin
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
          end else if (coi_fault_ram == "coi_map_waiting") begin
            flip_map_word(coi_fault_word);
          end else if (coi_fault_ram == "coi_chain_waiting") begin
            dut.g_coincidence.u_coi.u_judge.u_chain.u_ram.u_ram.storage[coi_fault_word][0] =
                ~dut.g_coincidence.u_coi.u_judge.u_chain.u_ram.u_ram.storage[coi_fault_word][0];
            if (block_queue_bits > 1) begin
              dut.g_coincidence.u_coi.u_judge.u_chain.u_ram.u_ram.storage[coi_fault_word][1] =
                  ~dut.g_coincidence.u_coi.u_judge.u_chain.u_ram.u_ram.storage[coi_fault_word][1];
            end
            pmt_tb_log::note("inject", $sformatf("chain table word %0d corrupted", coi_fault_word));
          end else if (coi_fault_ram == "coi_record_queue") begin
            word = (int'(dut.g_coincidence.u_coi.u_decide.hold_write_pointer) +
                    $size(dut.g_coincidence.u_coi.u_decide.u_hold_ram.u_ram.storage) - 1) %
                $size(dut.g_coincidence.u_coi.u_decide.u_hold_ram.u_ram.storage);
            dut.g_coincidence.u_coi.u_decide.u_hold_ram.u_ram.storage[word][0] =
                ~dut.g_coincidence.u_coi.u_decide.u_hold_ram.u_ram.storage[word][0];
            if (block_queue_bits > 1) begin
              dut.g_coincidence.u_coi.u_decide.u_hold_ram.u_ram.storage[word][1] =
                  ~dut.g_coincidence.u_coi.u_decide.u_hold_ram.u_ram.storage[word][1];
            end
            pmt_tb_log::note(
                "inject", $sformatf(
                "record queue word %0d (block %0d) corrupted after %0d cycles", word, target, waited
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

  `define PMT_TB_FLIP_WORD(STORAGE, WORD) \
    begin \
      STORAGE[WORD][0] = ~STORAGE[WORD][0]; \
      if (bits > 1) STORAGE[WORD][1] = ~STORAGE[WORD][1]; \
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

      // Reorder, clustering and counter RAMs
      "rob_pool": begin
        `PMT_TB_FLIP(dut.u_rob.u_pool.u_ram.u_ram.storage)
      end
      "rob_queue": begin
        `PMT_TB_FLIP(dut.u_rob.u_queue.u_ram.u_ram.storage)
      end
      "rob_queue_tag": begin
        `PMT_TB_FLIP(dut.u_rob.u_queue_tag.u_ram.u_ram.storage)
      end
      "cnd_table": begin
        if (env.inject_word < 0) begin
          `PMT_TB_FLIP(dut.u_cnd.u_save.u_table_ram.u_ram.storage)
        end else begin
          `PMT_TB_FLIP_WORD(dut.u_cnd.u_save.u_table_ram.u_ram.storage, env.inject_word)
        end
      end
      "sb2_counters": begin
        if (env.inject_word < 0) begin
          `PMT_TB_FLIP(dut.u_csr.u_counters.g_bank[UNIT_SB2-1].u_bank.u_ram.u_ram.storage)
        end else begin
          `PMT_TB_FLIP_WORD(dut.u_csr.u_counters.g_bank[UNIT_SB2-1].u_bank.u_ram.u_ram.storage,
                            env.inject_word)
        end
      end

      "coi_block_queue", "coi_map", "coi_map_waiting", "coi_chain_waiting", "coi_record_queue": begin
        if (!ENABLE_COINCIDENCE) begin
          pmt_tb_log::error("inject", $sformatf("no %s without the coincidence unit", ram));
        end else begin
          block_queue_bits    = bits;
          coi_fault_ram       = ram;
          coi_fault_word      = env.inject_word;
          block_queue_request = 1'b1;
          wait (!block_queue_request);
        end
      end
      default: pmt_tb_log::error("inject", $sformatf("unknown RAM %s", ram));
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Errors in the reorder pool and queue of one slot
  // ---------------------------------------------------------------------------
  // Paths into pmt_rob, besides the RAM storage above: read_pointer,
  // write_pointer, ram_write, push_data (word {beam, seq, buffer, present, epoch parity}),
  // staged and staged_address of the queue and its copy, and the slot
  // interface instance of pmt_top (dut.slot). The copy is written at the same
  // address as the queue.
  localparam int QUEUE_W = BEAM_W + SEQ_W + BUFFER_W + CHANNEL_BLOCKS + 1;
  localparam int POOL_WORDS = NUM_CHANNELS / 8;
  localparam int QUEUE_STAGE_LIMIT = 4;

  typedef struct {
    beam_t beam;
    seq_t  seq;
    bit    main_copy;
    bit    second_copy;
  } queue_watch_t;

  // A watch arms one pool word at a time and any number of queue entries. The
  // pool word is found at a rising edge and corrupted at the next falling
  // edge, after the RAM write of that edge and before any read of the slot.
  bit           pool_armed = 1'b0;
  beam_t        pool_beam;
  seq_t         pool_seq;
  int unsigned  pool_word;
  int           pool_address = -1;
  queue_watch_t queue_watches      [$];
  queue_watch_t queue_hit;
  int           queue_address = -1;
  bit           queue_staged_seen;
  int unsigned  queue_wait;

  always @(posedge clk) begin
    if (env != null && env.arm_pending) begin
      case (env.arm_ram)
        "rob_pool": begin
          pool_armed = 1'b1;
          pool_beam  = beam_t'(env.arm_beam);
          pool_seq   = seq_t'(env.arm_seq);
          pool_word  = env.arm_word;
        end
        "nrm_buffer": begin
          buffer_armed = 1'b1;
          buffer_beam  = beam_t'(env.arm_beam);
          buffer_seq   = seq_t'(env.arm_seq);
          buffer_beat  = env.arm_word;
        end
        "rob_queue", "rob_queue_both", "rob_queue_copy": begin
          queue_watches.push_back('{beam: beam_t'(env.arm_beam), seq: seq_t'(env.arm_seq),
                                  main_copy: env.arm_ram != "rob_queue_copy",
                                  second_copy: env.arm_ram != "rob_queue"});
        end
        default: pmt_tb_log::error("inject", $sformatf("no watch for RAM %s", env.arm_ram));
      endcase
      env.arm_pending = 1'b0;
    end

    if (pool_armed && reset_n && dut.slot.valid && dut.slot.token.beam == pool_beam &&
        dut.slot.token.seq == pool_seq) begin
      pool_armed = 1'b0;
      if (!dut.slot.token.has_buffer) begin
        pmt_tb_log::error("inject", $sformatf(
                          "beam %0d seq %0d left without a buffer", pool_beam, pool_seq));
      end else begin
        pool_address = int'(dut.slot.token.buffer) * POOL_WORDS + int'(pool_word);
      end
    end
  end

  // A queue push is written into the RAM one rising edge after ram_write,
  // while staged names its word, so the error goes in at the first falling
  // edge after that write. An error placed earlier would be overwritten.
  function automatic bit queue_staged();
    return (dut.u_rob.u_queue.staged && int'(dut.u_rob.u_queue.staged_address) == queue_address) ||
        (dut.u_rob.u_queue_tag.staged && int'(dut.u_rob.u_queue_tag.staged_address) == queue_address);
  endfunction

  always @(negedge clk) begin
    int unsigned bits = 2;

    if (pool_address >= 0) begin
      `PMT_TB_FLIP_WORD(dut.u_rob.u_pool.u_ram.u_ram.storage, pool_address)
      pmt_tb_log::note(
          "inject", $sformatf(
          "double-bit error in pool word %0d, beam %0d seq %0d", pool_address, pool_beam, pool_seq
          ));
      pool_address = -1;
    end

    if (queue_address >= 0) begin
      queue_wait++;
      if (queue_staged()) begin
        queue_staged_seen = 1'b1;
      end else if (queue_staged_seen) begin
        flip_queue_entry();
        queue_address = -1;
      end else if (queue_wait > QUEUE_STAGE_LIMIT) begin
        pmt_tb_log::error("inject", $sformatf(
                          "queue entry %0d of beam %0d seq %0d was never staged for its RAM write",
                          queue_address,
                          queue_hit.beam,
                          queue_hit.seq
                          ));
        queue_address = -1;
      end
    end

    if (reset_n && dut.u_rob.u_queue.ram_write) begin
      foreach (queue_watches[index]) begin
        if (dut.u_rob.u_queue.push_data[QUEUE_W-1-:BEAM_W] == queue_watches[index].beam &&
            dut.u_rob.u_queue.push_data[QUEUE_W-1-BEAM_W-:SEQ_W] == queue_watches[index].seq) begin
          if (queue_address >= 0) begin
            pmt_tb_log::error("inject", "two watched queue entries pushed within their staging");
          end
          queue_hit         = queue_watches[index];
          queue_address     = int'(dut.u_rob.u_queue.write_pointer);
          queue_staged_seen = 1'b0;
          queue_wait        = 0;
          queue_watches.delete(index);
          break;
        end
      end
    end
  end

  task automatic flip_queue_entry();
    int unsigned bits = 2;
    string copies;
    int unsigned read_pointer = int'(dut.u_rob.u_queue.read_pointer);
    int unsigned behind = (queue_address + POOL_BUFFERS - read_pointer) % POOL_BUFFERS;
    int unsigned stored = (int'(dut.u_rob.u_queue.write_pointer) + POOL_BUFFERS - read_pointer) %
        POOL_BUFFERS;

    if (behind >= stored) begin
      pmt_tb_log::error("inject", $sformatf(
                        "queue entry of beam %0d seq %0d left the RAM before its error was written",
                        queue_hit.beam,
                        queue_hit.seq
                        ));
      return;
    end
    if (queue_hit.main_copy) begin
      `PMT_TB_FLIP_WORD(dut.u_rob.u_queue.u_ram.u_ram.storage, queue_address)
      copies = "main copy";
    end
    if (queue_hit.second_copy) begin
      `PMT_TB_FLIP_WORD(dut.u_rob.u_queue_tag.u_ram.u_ram.storage, queue_address)
      copies = queue_hit.main_copy ? "both copies" : "second copy";
    end
    pmt_tb_log::note("inject", $sformatf(
                     "double-bit error in queue entry %0d (%s), beam %0d seq %0d",
                     queue_address,
                     copies,
                     queue_hit.beam,
                     queue_hit.seq
                     ));
  endtask

  // Every armed watch must have fired by the end of the run
  function void check_watches();
    if (pool_armed) pmt_tb_log::error("inject", "the armed pool word was never reached");
    foreach (queue_watches[index]) begin
      pmt_tb_log::error("inject", $sformatf(
                        "the armed queue entry of beam %0d seq %0d was never written",
                        queue_watches[index].beam,
                        queue_watches[index].seq
                        ));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Error in the spectrum buffer of pmt_nrm
  // ---------------------------------------------------------------------------
  // Word BEAT of either half is watched from the cycle the slot token of the
  // armed spectrum is taken. The first pass writes one half, and the first of
  // the two words to change is corrupted at that falling edge, before the
  // second pass reads it. The stream is drained before the token, so no
  // earlier spectrum writes either word meanwhile.
  localparam int BUFFER_HALF_WORDS = NUM_CHANNELS / 32;
  localparam int BUFFER_WAIT_LIMIT = 4000;
  localparam int BUFFER_CODE_BITS = 266;

  bit                                 buffer_armed = 1'b0;
  bit                                 buffer_watching = 1'b0;
  beam_t                              buffer_beam;
  seq_t                               buffer_seq;
  int unsigned                        buffer_beat;
  int unsigned                        buffer_wait;
  int unsigned                        buffer_faults_hit = 0;
  logic        [BUFFER_CODE_BITS-1:0] buffer_before          [2];

  always @(posedge clk) begin
    if (buffer_armed && reset_n && dut.slot.valid && dut.slot.ready &&
        dut.slot.token.beam == buffer_beam && dut.slot.token.seq == buffer_seq) begin
      buffer_armed    = 1'b0;
      buffer_watching = 1'b1;
      buffer_wait     = 0;
      for (int half = 0; half < 2; half++) begin
        buffer_before[half] = dut.u_nrm.u_buffer.u_ram.storage[BUFFER_HALF_WORDS*half+buffer_beat];
      end
    end
  end

  always @(negedge clk) begin
    if (buffer_watching) begin
      buffer_wait++;
      for (int half = 0; half < 2 && buffer_watching; half++) begin
        automatic int word = BUFFER_HALF_WORDS * half + int'(buffer_beat);
        if (dut.u_nrm.u_buffer.u_ram.storage[word] !== buffer_before[half]) begin
          dut.u_nrm.u_buffer.u_ram.storage[word][1:0] = ~dut.u_nrm.u_buffer.u_ram.storage[word][1:0];
          buffer_watching = 1'b0;
          buffer_faults_hit++;
          pmt_tb_log::note("inject", $sformatf(
                           "double-bit error in spectrum-buffer word %0d, beam %0d seq %0d, at cycle %0d",
                           word,
                           buffer_beam,
                           buffer_seq,
                           cycles
                           ));
        end
      end
      if (buffer_watching && buffer_wait > BUFFER_WAIT_LIMIT) begin
        pmt_tb_log::error("inject", $sformatf(
                          "no first-pass write of spectrum-buffer word %0d for beam %0d seq %0d",
                          buffer_beat,
                          buffer_beam,
                          buffer_seq
                          ));
        buffer_watching = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (env != null && env.dram_stray_pending) begin
      dram.send_stray(env.dram_stray_write, int'(env.dram_stray_id));
      env.dram_stray_pending = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (env != null && env.dram_stall_pending) begin
      dram.set_stall_percent(int'(env.dram_stall_percent));
      env.dram_stall_pending = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (env != null && env.inject_pending) begin
      if (env.inject_word < 0 || !inject_word(
              env.inject_ram, env.inject_bits, env.inject_word
          )) begin
        inject(env.inject_ram, env.inject_bits);
      end
      env.inject_pending = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Errors written into one word of RAM storage
  // ---------------------------------------------------------------------------
  // Paths of the reduced-size design:
  //   dut.u_nrm.u_stats.u_ram.u_ram.storage
  //   dut.u_box.u_history.u_history_ram.u_ram.storage
  //   dut.u_box.u_history.u_statistics_ram.u_ram.storage
  //   dut.u_sb1.u_table.u_entries.g_copy[0..1].u_copy.u_ram.storage
  //   dut.u_sb2.u_table.u_first.g_copy[0..1].u_copy.u_ram.storage
  //   dut.u_sb2.u_table.u_second.g_copy[0..1].u_copy.u_ram.storage
  //   dut.u_sb2.u_sum.g_cache[0..3].u_ram.storage, granule per lane, and
  //   the cache write port of dut.u_sb2.u_sum
  //   dut.u_sb1.u_lanes.g_bank[0..15].u_tile_a and u_tile_b (write port) and
  //   .g_granule[0..7].u_ram.storage
  //   dut.window_read and dut.tile_read (request and response signals)
  `define PMT_TB_FLIP_ONE(STORAGE) \
    if (word >= $size(STORAGE)) begin \
      pmt_tb_log::error("inject", $sformatf("word %0d is outside %s", word, ram)); \
    end else begin \
      STORAGE[word][0] = ~STORAGE[word][0]; \
      if (bits > 1) STORAGE[word][1] = ~STORAGE[word][1]; \
    end

  // Returns 0 for a RAM it does not know, which inject then takes
  function automatic bit inject_word(string ram, int unsigned bits, int unsigned word);
    inject_word = 1'b1;
    case (ram)
      "nrm_statistics": begin
        `PMT_TB_FLIP_ONE(dut.u_nrm.u_stats.u_ram.u_ram.storage)
      end
      "box_history": begin
        `PMT_TB_FLIP_ONE(dut.u_box.u_history.u_history_ram.u_ram.storage)
      end
      "box_statistics": begin
        `PMT_TB_FLIP_ONE(dut.u_box.u_history.u_statistics_ram.u_ram.storage)
      end
      "plan_copy0": begin
        `PMT_TB_FLIP_ONE(dut.u_sb1.u_table.u_entries.g_copy[0].u_copy.u_ram.storage)
      end
      "plan_copy1": begin
        `PMT_TB_FLIP_ONE(dut.u_sb1.u_table.u_entries.g_copy[1].u_copy.u_ram.storage)
      end
      "delay_first_copy0": begin
        `PMT_TB_FLIP_ONE(dut.u_sb2.u_table.u_first.g_copy[0].u_copy.u_ram.storage)
      end
      "delay_first_copy1": begin
        `PMT_TB_FLIP_ONE(dut.u_sb2.u_table.u_first.g_copy[1].u_copy.u_ram.storage)
      end
      "delay_second_copy0": begin
        `PMT_TB_FLIP_ONE(dut.u_sb2.u_table.u_second.g_copy[0].u_copy.u_ram.storage)
      end
      "delay_second_copy1": begin
        `PMT_TB_FLIP_ONE(dut.u_sb2.u_table.u_second.g_copy[1].u_copy.u_ram.storage)
      end
      default: inject_word = 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Errors written into a live word between its write and its read
  // ---------------------------------------------------------------------------
  // A window-cache word is followed from its window request to its response
  // beat, and the write of the named lane at the address that the request's
  // cache slot gives is the word to corrupt. A tile-buffer word is followed
  // from its tile read, and the tile-buffer write carrying the data of the
  // response beat is the word to corrupt. Ports are sampled at the falling
  // edge, where they hold what the next rising edge takes, and the bits are
  // flipped at the falling edge after the write has landed.
  localparam int unsigned CACHE_LANES = 32;
  localparam int unsigned CACHE_PIECE_W = 22;
  localparam int unsigned TILE_BANKS = 16;
  localparam int unsigned TILE_GRANULES = 8;

  typedef struct packed {
    int unsigned beam;
    int unsigned subband;
    int unsigned first_seq;
    int unsigned tag;
    bit          target;
  } window_request_t;

  typedef struct packed {
    int unsigned beam;
    int unsigned seq;
    int unsigned tile;
  } tile_request_t;

  // Write ports of the lanes and banks
  logic                          cache_write_enable [CACHE_LANES];
  int unsigned                   cache_write_address[CACHE_LANES];
  logic                          tile_write_enable  [ TILE_BANKS];
  int unsigned                   tile_write_address [ TILE_BANKS];
  logic        [DRAM_DATA_W-1:0] tile_write_data    [ TILE_BANKS];

  for (genvar lane = 0; lane < CACHE_LANES; lane++) begin : g_cache_port
    assign cache_write_enable[lane] = dut.u_sb2.u_sum.init_write ||
        (dut.u_sb2.u_sum.cache_write && dut.u_sb2.u_sum.cache_upper == (lane >= 16));
    assign cache_write_address[lane] = int'(dut.u_sb2.u_sum.init_write ?
                                           dut.u_sb2.u_sum.init_address : dut.u_sb2.u_sum.cache_address);
  end

  // The copies write a beat one cycle after the lanes take it
  logic [DRAM_DATA_W-1:0] tile_bus_data;

  always @(posedge clk) begin
    tile_bus_data <= dut.u_sb1.u_lanes.tile_write_data;
  end

  for (genvar bank = 0; bank < TILE_BANKS; bank++) begin : g_tile_port
    assign tile_write_enable[bank]  = dut.u_sb1.u_lanes.g_bank[bank].u_tile_a.write_enable;
    assign tile_write_address[bank] = int'(dut.u_sb1.u_lanes.g_bank[bank].u_tile_a.write_address);
    assign tile_write_data[bank]    = tile_bus_data;
  end

  // Targets from +window_fault and +tile_fault
  window_request_t                   window_requests          [$];
  window_request_t                   window_target;
  int unsigned                       window_target_beat;
  int unsigned                       window_target_lane;
  int unsigned                       window_target_half;
  int unsigned                       window_target_block;
  int unsigned                       window_target_occurrence;
  int unsigned                       window_matches;
  bit                                window_block_started;
  int unsigned                       window_target_address;
  int unsigned                       window_response_beat;
  bit                                window_fault_armed;
  bit                                window_fault_seen;
  longint unsigned                   window_flip_cycle;
  int unsigned                       window_faults_hit;

  tile_request_t                     tile_requests            [$];
  tile_request_t                     tile_target;
  int unsigned                       tile_target_beat;
  int unsigned                       tile_response_beat;
  logic            [DRAM_DATA_W-1:0] tile_target_data;
  bit                                tile_fault_armed;
  bit                                tile_fault_seen;
  int unsigned                       tile_flip_bank;
  int unsigned                       tile_flip_address;
  longint unsigned                   tile_flip_cycle;
  int unsigned                       tile_faults_hit;

  initial begin
    string path;
    int    fd;
    window_fault_armed = 1'b0;
    window_fault_seen  = 1'b0;
    window_block_started = 1'b0;
    window_faults_hit  = 0;
    window_flip_cycle  = 0;
    tile_fault_armed   = 1'b0;
    tile_fault_seen    = 1'b0;
    tile_faults_hit    = 0;
    tile_flip_cycle    = 0;
    if ($value$plusargs("window_fault=%s", path)) begin
      fd = $fopen(path, "r");
      if (fd == 0 || $fscanf(
              fd,
              "%d %d %h %d %d %d %h %d",
              window_target.beam,
              window_target.subband,
              window_target.first_seq,
              window_target_beat,
              window_target_lane,
              window_target_half,
              window_target_block,
              window_target_occurrence
          ) != 8) begin
        $fatal(1, "cannot read the window-cache fault from %s", path);
      end
      $fclose(fd);
      window_fault_armed = 1'b1;
    end
    if ($value$plusargs("tile_fault=%s", path)) begin
      fd = $fopen(path, "r");
      if (fd == 0 || $fscanf(
              fd,
              "%d %h %d %d",
              tile_target.beam,
              tile_target.seq,
              tile_target.tile,
              tile_target_beat
          ) != 4) begin
        $fatal(1, "cannot read the tile-buffer fault from %s", path);
      end
      $fclose(fd);
      tile_fault_armed = 1'b1;
    end
  end

  // Window requests and responses. A first sequence can recur in another
  // block of the beam, so only requests made after stage 2 has taken the
  // target beam-block's token are counted.
  always @(negedge clk) begin
    if (!reset_n) begin
      window_requests.delete();
      window_response_beat = 0;
      window_block_started = 1'b0;
      window_matches = 0;
    end else if (window_fault_armed && !window_fault_seen) begin
      if (dut.sb2_token.valid && dut.sb2_token.ready) begin
        window_block_started = int'(dut.sb2_token.token.beam) == window_target.beam &&
            int'(dut.sb2_token.token.block) == window_target_block;
        window_matches = 0;
      end

      // Several groups of the block can ask for the same window of a
      // subband, so the target is the request of the given occurrence
      if (dut.window_read.req_valid && dut.window_read.req_ready) begin
        bit target;
        target = window_block_started && int'(dut.window_read.req_beam) == window_target.beam &&
            int'(dut.window_read.req_subband) == window_target.subband &&
            int'(dut.window_read.req_first_seq) == window_target.first_seq;
        if (target) begin
          target = window_matches == window_target_occurrence;
          window_matches++;
        end
        window_requests.push_back(
            '{int'(dut.window_read.req_beam), int'(dut.window_read.req_subband),
            int'(dut.window_read.req_first_seq), int'(dut.window_read.req_tag), target});
      end
      if (dut.window_read.rsp_valid && window_requests.size() > 0) begin
        if (window_requests[0].target && window_response_beat == window_target_beat) begin
          window_fault_seen = 1'b1;
          window_target_address = 2 * (NUM_SUBBANDS * (window_requests[0].tag / 32) +
                                       window_target.subband) + window_target_half;
        end
        if (dut.window_read.rsp_last) begin
          void'(window_requests.pop_front());
          window_response_beat = 0;
        end else begin
          window_response_beat++;
        end
      end
    end
    if (window_fault_seen && cache_write_enable[window_target_lane] &&
        cache_write_address[window_target_lane] == window_target_address) begin
      window_fault_seen  = 1'b0;
      window_fault_armed = 1'b0;
      window_flip_cycle  = cycles + 1;
    end
  end

  // Tile reads and responses
  always @(negedge clk) begin
    if (!reset_n) begin
      tile_requests.delete();
      tile_response_beat = 0;
    end else if (tile_fault_armed && !tile_fault_seen) begin
      if (dut.tile_read.req_valid && dut.tile_read.req_ready) begin
        tile_requests.push_back('{int'(dut.tile_read.req_beam), int'(dut.tile_read.req_seq),
                                int'(dut.tile_read.req_tile)});
      end
      if (dut.tile_read.rsp_valid && tile_requests.size() > 0) begin
        if (tile_requests[0] == tile_target && tile_response_beat == tile_target_beat) begin
          tile_fault_seen  = 1'b1;
          tile_target_data = dut.tile_read.rsp_data;
        end
        if (dut.tile_read.rsp_last) begin
          void'(tile_requests.pop_front());
          tile_response_beat = 0;
        end else begin
          tile_response_beat++;
        end
      end
    end
    for (int bank = 0; bank < TILE_BANKS; bank++) begin
      if (tile_fault_seen && tile_write_enable[bank] && tile_write_data[bank] == tile_target_data) begin
        tile_fault_seen   = 1'b0;
        tile_fault_armed  = 1'b0;
        tile_flip_bank    = bank;
        tile_flip_address = tile_write_address[bank];
        tile_flip_cycle   = cycles + 1;
      end
    end
  end

  // Flips, one falling edge after the write. Half h of lane l is granule
  // l mod 16 of cache RAM 2h + l / 16, at the cache address without h.
  for (genvar lane = 0; lane < CACHE_LANES; lane++) begin : g_window_flip
    for (genvar half = 0; half < 2; half++) begin : g_half
      localparam int unsigned RAM = 2 * half + lane / 16;
      localparam int unsigned BIT = CACHE_PIECE_W * (lane % 16);

      always @(negedge clk) begin
        if (window_flip_cycle != 0 && window_flip_cycle == cycles && window_target_lane == lane
            && window_target_address % 2 == half) begin
          dut.u_sb2.u_sum.g_cache[RAM].u_ram.storage[window_target_address/2][BIT+:2] =
              ~dut.u_sb2.u_sum.g_cache[RAM].u_ram.storage[window_target_address/2][BIT+:2];
          window_faults_hit++;
          $display("window fault: lane %0d address %0d corrupted at cycle %0d", lane,
                   window_target_address, cycles);
        end
      end
    end
  end

  // Copies a and b of a bank hold the same words for the two read ports, so
  // both are corrupted. Every granule of the word gets the double-bit error,
  // so that any read of the word finds it.
  for (genvar bank = 0; bank < TILE_BANKS; bank++) begin : g_tile_flip
    for (genvar granule = 0; granule < TILE_GRANULES; granule++) begin : g_granule
      always @(negedge clk) begin
        if (tile_flip_cycle != 0 && tile_flip_cycle == cycles && tile_flip_bank == bank) begin
          dut.u_sb1.u_lanes.g_bank[bank].u_tile_a.u_ram.g_granule[granule].u_ram.storage[tile_flip_address][1:0] =
              ~dut.u_sb1.u_lanes.g_bank[bank].u_tile_a.u_ram.g_granule[granule].u_ram.storage[tile_flip_address][1:0];
          dut.u_sb1.u_lanes.g_bank[bank].u_tile_b.u_ram.g_granule[granule].u_ram.storage[tile_flip_address][1:0] =
              ~dut.u_sb1.u_lanes.g_bank[bank].u_tile_b.u_ram.g_granule[granule].u_ram.storage[tile_flip_address][1:0];
        end
      end
    end

    always @(negedge clk) begin
      if (tile_flip_cycle != 0 && tile_flip_cycle == cycles && tile_flip_bank == bank) begin
        tile_faults_hit++;
        $display("tile fault: bank %0d address %0d corrupted at cycle %0d", bank,
                 tile_flip_address, cycles);
      end
    end
  end

`else

  // A netlist run has no unit hierarchy to write errors into, so a request
  // for one fails the test
  bit          window_fault_armed = 1'b0;
  int unsigned window_faults_hit = 0;
  bit          tile_fault_armed = 1'b0;
  int unsigned tile_faults_hit = 0;
  bit          buffer_armed = 1'b0;
  bit          buffer_watching = 1'b0;

  task automatic inject(string ram, int unsigned bits);
    pmt_tb_log::error("inject", $sformatf("no %0d-bit error in %s in a netlist run", bits, ram));
  endtask

  function void check_watches();
  endfunction

`endif

  // ---------------------------------------------------------------------------
  // Window reads across the subband ring wrap
  // ---------------------------------------------------------------------------
  // ring_watch.txt names the ring (K and base) and the series words that stage
  // 2 reads for one pulse. Every ID-3 burst that covers such a word is printed,
  // and so is every request split at the ring wrap on a watched series (a
  // burst ending in slot K-1 followed on ID 3 by one starting in slot 0).
  localparam int unsigned WINDOW_ID = 3;
  localparam int unsigned SERIES_BYTES = 64;

  typedef struct {
    int unsigned    beam;
    int unsigned    subband;
    int unsigned    trial;
    int unsigned    slot;
    longint unsigned address;
    int unsigned    reads;
  } watched_word_t;

  watched_word_t   watched_words        [$];
  bit              ring_watch_on = 1'b0;
  int unsigned     watch_ring_blocks;
  longint unsigned watch_ring_base;
  longint unsigned previous_window_end;
  int unsigned     wrap_splits = 0;

  initial begin
    string         path;
    int            fd;
    string         line;
    watched_word_t word;

    if ($value$plusargs("ring_watch=%s", path)) begin
      fd = $fopen(path, "r");
      if (fd == 0) begin
        pmt_tb_log::error("ring", $sformatf("cannot open %s", path));
      end else begin
        ring_watch_on = 1'b1;
        while ($fgets(
            line, fd
        ) != 0) begin
          if ($sscanf(line, "ring %d %h", watch_ring_blocks, watch_ring_base) == 2) continue;
          if ($sscanf(
                  line,
                  "series %d %d %d %d %h",
                  word.beam,
                  word.subband,
                  word.trial,
                  word.slot,
                  word.address
              ) != 5) begin
            pmt_tb_log::error("ring", $sformatf("bad line in %s: %s", path, line));
            continue;
          end
          word.reads = 0;
          watched_words.push_back(word);
        end
        $fclose(fd);
        if (watch_ring_blocks == 0 || watched_words.size() == 0) begin
          pmt_tb_log::error("ring", $sformatf("%s names no ring or no series", path));
        end
      end
    end
  end

  function automatic longint unsigned series_of(longint unsigned address);
    return (address - watch_ring_base) / (SERIES_BYTES * watch_ring_blocks);
  endfunction

  function automatic int unsigned slot_of(longint unsigned address);
    return int'(((address - watch_ring_base) / SERIES_BYTES) % watch_ring_blocks);
  endfunction

  always @(posedge clk) begin
    if (ring_watch_on && reset_n && dram_arvalid && dram_arready && dram_arid == WINDOW_ID) begin
      longint unsigned first;
      longint unsigned last;
      bit              watched;

      first   = longint'(dram_araddr);
      last    = first + (longint'(dram_arlen) + 1) * (DRAM_DATA_W / 8) - 1;
      watched = 1'b0;

      foreach (watched_words[index]) begin
        if (series_of(watched_words[index].address) == series_of(first)) watched = 1'b1;
        if (watched_words[index].address >= first && watched_words[index].address <= last) begin
          watched_words[index].reads++;
          $display(
              "ring: cycle %0d window burst 0x%0h, %0d beats, reads beam %0d subband %0d trial %0d slot %0d",
              cycles, first, dram_arlen + 1, watched_words[index].beam,
              watched_words[index].subband, watched_words[index].trial, watched_words[index].slot);
        end
      end
      if (watched && slot_of(
              first
          ) == 0 && series_of(
              previous_window_end
          ) == series_of(
              first
          ) && slot_of(
              previous_window_end
          ) == watch_ring_blocks - 1) begin
        wrap_splits++;
        $display(
            "ring: cycle %0d window request split at the ring wrap, slot %0d at 0x%0h then slot 0 at 0x%0h",
            cycles, watch_ring_blocks - 1, previous_window_end, first);
      end
      previous_window_end = last;
    end
  end

  function void check_ring_watch();
    if (!ring_watch_on) return;
    foreach (watched_words[index]) begin
      if (watched_words[index].reads == 0) begin
        pmt_tb_log::error("ring", $sformatf(
                          "no window burst read 0x%0h (subband %0d slot %0d)",
                          watched_words[index].address,
                          watched_words[index].subband,
                          watched_words[index].slot
                          ));
      end
    end
    $display("ring: %0d window requests of the watched series split at the ring wrap", wrap_splits);
    if (wrap_splits == 0)
      pmt_tb_log::error("ring", "no watched window request crossed the ring wrap");
  endfunction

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
    string       host_fault_path;
    string       case_c = "";
    int unsigned nested_frame = 60;
    int          truncated_max = -1;
    int unsigned host_stall;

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
    void'($value$plusargs("case_c=%s", case_c));
    void'($value$plusargs("nested_frame=%d", nested_frame));
    void'($value$plusargs("truncated_max=%d", truncated_max));

    mac_bus.reset_n       = 1'b0;
    axil_bus.reset_n      = 1'b0;
    mac_bus.tvalid        = 1'b0;

    env                   = new(mac_bus, axil_bus, host_bus, trigger_bus);
    env.quiet_limit       = quiet;
    env.truncated_count   = truncated_count;
    env.truncated_info    = truncated_info;
    env.truncated_max     = truncated_max;
    env.nonzero_unit      = nonzero_unit;
    env.nonzero_id        = nonzero_id;
    env.built_coincidence = ENABLE_COINCIDENCE;
    env.built_zero_dm     = ENABLE_ZERO_DM;
    env.setup(seed, heavy != 0);
    if (trigger_ready >= 0) env.trigger.ready_percent = trigger_ready;

    // Host port settings that replace the random ones
    if ($value$plusargs("host_stall=%d", host_stall)) begin
      env.host.aw_stall_percent = host_stall;
      env.host.w_stall_percent  = host_stall;
    end
    void'($value$plusargs("host_b_delay_min=%d", env.host.b_delay_min));
    void'($value$plusargs("host_b_delay_max=%d", env.host.b_delay_max));
    env.trigger.stalled = trigger_stall != 0;
    env.scoreboard.allow_drops = ring_drops != 0;
    if ($value$plusargs("host_faults=%s", host_fault_path)) env.host.load_faults(host_fault_path);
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

      // MAC resets close together, checked to the end of case a; then a core
      // reset inside a MAC reset in the stream of case b, which gives no
      // record, and case c on the fresh core. The frame offered as the MAC
      // reset ends reaches the unconfigured core and is dropped on its
      // destination MAC.
      "reset_mac_twice": begin
        logic [31:0] counter_lost;
        env.load_case(case_a);
        env.wait_frame(cut_frame, cut_beat);
        env.mac_resets_close(cut_frame);
        env.finish_traffic("run");
        env.load_stream(case_b);
        env.wait_frame(nested_frame, cut_beat);
        env.mac_and_core_reset(24, 300);
        env.scoreboard.finish("before the core reset", 1'b1);
        env.trigger.finish("before the core reset", 1'b1);
        env.wait_frame_start();
        env.load_case(case_c);
        env.expect_counter(UNIT_ING, ING_DESTINATION_MAC, 0, 1);
        env.truncated_count = 0;
        env.truncated_max   = -1;
        env.truncated_info  = -1;
        env.finish_traffic("after the core reset");
        env.registers.read_okay(REG_COUNTER_LOST, counter_lost);
        if (counter_lost != 0) begin
          pmt_tb_log::error("test", $sformatf(
                            "COUNTER_LOST reads %0d after the core reset", counter_lost));
        end
      end

      // Cases a, b and, when given, c in turn, each on a fresh core
      "sequence": begin
        env.load_case(case_a);
        env.finish_traffic("case a");
        env.mac.hold = 1'b1;
        env.core_reset(24);
        env.load_case(case_b);
        env.finish_traffic("case b");
        if (case_c != "") begin
          env.mac.hold = 1'b1;
          env.core_reset(24);
          env.load_case(case_c);
          env.finish_traffic("case c");
        end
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
    if (window_fault_armed && window_faults_hit == 0) begin
      pmt_tb_log::error("test", "the window-cache fault found no write of its word");
    end
    if (tile_fault_armed && tile_faults_hit == 0) begin
      pmt_tb_log::error("test", "the tile-buffer fault found no write of its word");
    end
    check_watches();
    check_ring_watch();
    env.host.check_faults();
    if (buffer_armed || buffer_watching) begin
      pmt_tb_log::error("test", "the armed spectrum-buffer word was never written");
    end
    if (dram.stray_reads.size() + dram.stray_writes.size() != 0) begin
      pmt_tb_log::error("test", "a stray DRAM response was never sent");
    end
    if (dram.hold_overtakes != 0 || dram.write_holds.size() != 0) begin
      pmt_tb_log::error("test", $sformatf(
                        "%0d held bursts overtaken on their ID before the late response, %0d holds not ended",
                        dram.hold_overtakes,
                        dram.write_holds.size()
                        ));
    end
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
