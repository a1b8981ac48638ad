// =============================================================================
// tb_pmt_csr_reset.sv : pmt_csr netlist leaving reset from X
// =============================================================================

`timescale 1ns / 1ps

module tb_pmt_csr_reset;

  localparam int RESET_CYCLES = 16;
  localparam int WATCH_CYCLES = 512;

  logic          clk = 1'b0;
  logic          reset = 1'b1;
  logic          s_axil_awready;
  logic          s_axil_wready;
  logic [   1:0] s_axil_bresp;
  logic          s_axil_bvalid;
  logic          s_axil_arready;
  logic [  31:0] s_axil_rdata;
  logic [   1:0] s_axil_rresp;
  logic          s_axil_rvalid;
  logic          irq;
  logic [ 107:0] cfg_network;
  logic [1231:0] bindings;
  logic [  51:0] cfg_reorder;
  logic [ 811:0] cfg_search;
  logic [ 111:0] cfg_memory;
  logic [ 205:0] cfg_output;
  logic          commit_pending;
  logic [  26:0] commit_block;
  logic          commit_new_epoch;
  logic          current_bank;
  logic          plan_table_active_bank;
  logic [  15:0] plan_table_write_address;
  logic          plan_table_write_bank;
  logic [  31:0] plan_table_write_data;
  logic          plan_table_write_valid;
  logic          delay_table_active_bank;
  logic [  15:0] delay_table_write_address;
  logic          delay_table_write_bank;
  logic [  31:0] delay_table_write_data;
  logic          delay_table_write_valid;
  logic          log_ing_ready;
  logic          log_rob_ready;
  logic          log_nrm_ready;
  logic          log_mem_ready;
  logic          log_sb1_ready;
  logic          log_sb2_ready;
  logic          log_box_ready;
  logic          log_cnd_ready;
  logic          log_coi_ready;
  logic          log_dma_ready;
  logic          scrub_nrm_tick;
  logic          scrub_rob_tick;
  logic          scrub_sb1_tick;
  logic          scrub_sb2_tick;
  logic          scrub_box_tick;
  logic          scrub_cnd_tick;
  logic          scrub_coi_tick;
  logic [  31:0] ring_consumer;

  always #1.25 clk = ~clk;

  // Every input is driven and idle, so only the flops start unknown
  pmt_csr_netlist u_dut (
      .clk                        (clk),
      .reset                      (reset),
      .s_axil_awaddr              ('0),
      .s_axil_awvalid             (1'b0),
      .s_axil_awready             (s_axil_awready),
      .s_axil_wdata               ('0),
      .s_axil_wstrb               ('0),
      .s_axil_wvalid              (1'b0),
      .s_axil_wready              (s_axil_wready),
      .s_axil_bresp               (s_axil_bresp),
      .s_axil_bvalid              (s_axil_bvalid),
      .s_axil_bready              (1'b1),
      .s_axil_araddr              ('0),
      .s_axil_arvalid             (1'b0),
      .s_axil_arready             (s_axil_arready),
      .s_axil_rdata               (s_axil_rdata),
      .s_axil_rresp               (s_axil_rresp),
      .s_axil_rvalid              (s_axil_rvalid),
      .s_axil_rready              (1'b1),
      .irq                        (irq),
      .cfg_network                (cfg_network),
      .bindings                   (bindings),
      .cfg_reorder                (cfg_reorder),
      .cfg_search                 (cfg_search),
      .cfg_memory                 (cfg_memory),
      .cfg_output                 (cfg_output),
      .commit_pending             (commit_pending),
      .commit_block               (commit_block),
      .commit_new_epoch           (commit_new_epoch),
      .current_bank               (current_bank),
      .commit_passed              (1'b0),
      .block_retired              (1'b0),
      .retired_beam               ('0),
      .retired_bank               (1'b0),
      .slot_valid                 (1'b0),
      .slot_ready                 (1'b1),
      .slot_bank                  (1'b0),
      .spectrum_valid             (1'b0),
      .spectrum_ready             (1'b1),
      .spectrum_last              (1'b0),
      .spectrum_beam              ('0),
      .spectrum_index             ('0),
      .spectrum_epoch             (1'b0),
      .spectrum_bank              (1'b0),
      .\plan_table.active_bank    (plan_table_active_bank),
      .\plan_table.bank_busy      (1'b0),
      .\plan_table.load_error     (1'b0),
      .\plan_table.plan_cost      ('0),
      .\plan_table.write_address  (plan_table_write_address),
      .\plan_table.write_bank     (plan_table_write_bank),
      .\plan_table.write_data     (plan_table_write_data),
      .\plan_table.write_valid    (plan_table_write_valid),
      .\delay_table.active_bank   (delay_table_active_bank),
      .\delay_table.bank_busy     (1'b0),
      .\delay_table.load_error    (1'b0),
      .\delay_table.plan_cost     ('0),
      .\delay_table.write_address (delay_table_write_address),
      .\delay_table.write_bank    (delay_table_write_bank),
      .\delay_table.write_data    (delay_table_write_data),
      .\delay_table.write_valid   (delay_table_write_valid),
      .\count_ing.beam            ('0),
      .\count_ing.counter         ('0),
      .\count_ing.valid           (1'b0),
      .\count_rob.beam            ('0),
      .\count_rob.counter         ('0),
      .\count_rob.valid           (1'b0),
      .\count_nrm.beam            ('0),
      .\count_nrm.counter         ('0),
      .\count_nrm.valid           (1'b0),
      .\count_mem.beam            ('0),
      .\count_mem.counter         ('0),
      .\count_mem.valid           (1'b0),
      .\count_sb1.beam            ('0),
      .\count_sb1.counter         ('0),
      .\count_sb1.valid           (1'b0),
      .\count_sb2.beam            ('0),
      .\count_sb2.counter         ('0),
      .\count_sb2.valid           (1'b0),
      .\count_box.beam            ('0),
      .\count_box.counter         ('0),
      .\count_box.valid           (1'b0),
      .\count_cnd.beam            ('0),
      .\count_cnd.counter         ('0),
      .\count_cnd.valid           (1'b0),
      .\count_coi.beam            ('0),
      .\count_coi.counter         ('0),
      .\count_coi.valid           (1'b0),
      .\count_dma.beam            ('0),
      .\count_dma.counter         ('0),
      .\count_dma.valid           (1'b0),
      .\log_ing.event_entry       ('0),
      .\log_ing.ready             (log_ing_ready),
      .\log_ing.valid             (1'b0),
      .\log_rob.event_entry       ('0),
      .\log_rob.ready             (log_rob_ready),
      .\log_rob.valid             (1'b0),
      .\log_nrm.event_entry       ('0),
      .\log_nrm.ready             (log_nrm_ready),
      .\log_nrm.valid             (1'b0),
      .\log_mem.event_entry       ('0),
      .\log_mem.ready             (log_mem_ready),
      .\log_mem.valid             (1'b0),
      .\log_sb1.event_entry       ('0),
      .\log_sb1.ready             (log_sb1_ready),
      .\log_sb1.valid             (1'b0),
      .\log_sb2.event_entry       ('0),
      .\log_sb2.ready             (log_sb2_ready),
      .\log_sb2.valid             (1'b0),
      .\log_box.event_entry       ('0),
      .\log_box.ready             (log_box_ready),
      .\log_box.valid             (1'b0),
      .\log_cnd.event_entry       ('0),
      .\log_cnd.ready             (log_cnd_ready),
      .\log_cnd.valid             (1'b0),
      .\log_coi.event_entry       ('0),
      .\log_coi.ready             (log_coi_ready),
      .\log_coi.valid             (1'b0),
      .\log_dma.event_entry       ('0),
      .\log_dma.ready             (log_dma_ready),
      .\log_dma.valid             (1'b0),
      .\scrub_nrm.corrected       ('0),
      .\scrub_nrm.tick            (scrub_nrm_tick),
      .\scrub_nrm.uncorrectable   ('0),
      .\scrub_rob.corrected       ('0),
      .\scrub_rob.tick            (scrub_rob_tick),
      .\scrub_rob.uncorrectable   ('0),
      .\scrub_sb1.corrected       ('0),
      .\scrub_sb1.tick            (scrub_sb1_tick),
      .\scrub_sb1.uncorrectable   ('0),
      .\scrub_sb2.corrected       ('0),
      .\scrub_sb2.tick            (scrub_sb2_tick),
      .\scrub_sb2.uncorrectable   ('0),
      .\scrub_box.corrected       ('0),
      .\scrub_box.tick            (scrub_box_tick),
      .\scrub_box.uncorrectable   ('0),
      .\scrub_cnd.corrected       ('0),
      .\scrub_cnd.tick            (scrub_cnd_tick),
      .\scrub_cnd.uncorrectable   ('0),
      .\scrub_coi.corrected       ('0),
      .\scrub_coi.tick            (scrub_coi_tick),
      .\scrub_coi.uncorrectable   ('0),
      .coi_log_dropped            ('0),
      .rams_cleared               (1'b0),
      .fatal_error                (1'b0),
      .stage2_busy                (1'b0),
      .dma_interrupt              (1'b0),
      .ring_producer              ('0),
      .ring_consumer              (ring_consumer)
  );

  // Control outputs: handshakes, strobes and status, not the fields that a valid qualifies
  wire [2582:0] control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    irq,
    cfg_network,
    bindings,
    cfg_reorder,
    cfg_search,
    cfg_memory,
    cfg_output,
    commit_pending,
    current_bank,
    plan_table_active_bank,
    plan_table_write_valid,
    delay_table_active_bank,
    delay_table_write_valid,
    log_ing_ready,
    log_rob_ready,
    log_nrm_ready,
    log_mem_ready,
    log_sb1_ready,
    log_sb2_ready,
    log_box_ready,
    log_cnd_ready,
    log_coi_ready,
    log_dma_ready,
    scrub_nrm_tick,
    scrub_rob_tick,
    scrub_sb1_tick,
    scrub_sb2_tick,
    scrub_box_tick,
    scrub_cnd_tick,
    scrub_coi_tick,
    ring_consumer
  };

  task automatic show_unknown();
    if ((^s_axil_awready) === 1'bx) $display("  s_axil_awready unknown: %b", s_axil_awready);
    if ((^s_axil_wready) === 1'bx) $display("  s_axil_wready unknown: %b", s_axil_wready);
    if ((^s_axil_bvalid) === 1'bx) $display("  s_axil_bvalid unknown: %b", s_axil_bvalid);
    if ((^s_axil_arready) === 1'bx) $display("  s_axil_arready unknown: %b", s_axil_arready);
    if ((^s_axil_rvalid) === 1'bx) $display("  s_axil_rvalid unknown: %b", s_axil_rvalid);
    if ((^irq) === 1'bx) $display("  irq unknown: %b", irq);
    if ((^cfg_network) === 1'bx) $display("  cfg_network unknown: %b", cfg_network);
    if ((^bindings) === 1'bx) $display("  bindings unknown: %b", bindings);
    if ((^cfg_reorder) === 1'bx) $display("  cfg_reorder unknown: %b", cfg_reorder);
    if ((^cfg_search) === 1'bx) $display("  cfg_search unknown: %b", cfg_search);
    if ((^cfg_memory) === 1'bx) $display("  cfg_memory unknown: %b", cfg_memory);
    if ((^cfg_output) === 1'bx) $display("  cfg_output unknown: %b", cfg_output);
    if ((^commit_pending) === 1'bx) $display("  commit_pending unknown: %b", commit_pending);
    if ((^current_bank) === 1'bx) $display("  current_bank unknown: %b", current_bank);
    if ((^plan_table_active_bank) === 1'bx)
      $display("  plan_table.active_bank unknown: %b", plan_table_active_bank);
    if ((^plan_table_write_valid) === 1'bx)
      $display("  plan_table.write_valid unknown: %b", plan_table_write_valid);
    if ((^delay_table_active_bank) === 1'bx)
      $display("  delay_table.active_bank unknown: %b", delay_table_active_bank);
    if ((^delay_table_write_valid) === 1'bx)
      $display("  delay_table.write_valid unknown: %b", delay_table_write_valid);
    if ((^log_ing_ready) === 1'bx) $display("  log_ing.ready unknown: %b", log_ing_ready);
    if ((^log_rob_ready) === 1'bx) $display("  log_rob.ready unknown: %b", log_rob_ready);
    if ((^log_nrm_ready) === 1'bx) $display("  log_nrm.ready unknown: %b", log_nrm_ready);
    if ((^log_mem_ready) === 1'bx) $display("  log_mem.ready unknown: %b", log_mem_ready);
    if ((^log_sb1_ready) === 1'bx) $display("  log_sb1.ready unknown: %b", log_sb1_ready);
    if ((^log_sb2_ready) === 1'bx) $display("  log_sb2.ready unknown: %b", log_sb2_ready);
    if ((^log_box_ready) === 1'bx) $display("  log_box.ready unknown: %b", log_box_ready);
    if ((^log_cnd_ready) === 1'bx) $display("  log_cnd.ready unknown: %b", log_cnd_ready);
    if ((^log_coi_ready) === 1'bx) $display("  log_coi.ready unknown: %b", log_coi_ready);
    if ((^log_dma_ready) === 1'bx) $display("  log_dma.ready unknown: %b", log_dma_ready);
    if ((^scrub_nrm_tick) === 1'bx) $display("  scrub_nrm.tick unknown: %b", scrub_nrm_tick);
    if ((^scrub_rob_tick) === 1'bx) $display("  scrub_rob.tick unknown: %b", scrub_rob_tick);
    if ((^scrub_sb1_tick) === 1'bx) $display("  scrub_sb1.tick unknown: %b", scrub_sb1_tick);
    if ((^scrub_sb2_tick) === 1'bx) $display("  scrub_sb2.tick unknown: %b", scrub_sb2_tick);
    if ((^scrub_box_tick) === 1'bx) $display("  scrub_box.tick unknown: %b", scrub_box_tick);
    if ((^scrub_cnd_tick) === 1'bx) $display("  scrub_cnd.tick unknown: %b", scrub_cnd_tick);
    if ((^scrub_coi_tick) === 1'bx) $display("  scrub_coi.tick unknown: %b", scrub_coi_tick);
    if ((^ring_consumer) === 1'bx) $display("  ring_consumer unknown: %b", ring_consumer);
  endtask

  task automatic release_reset();
    reset <= 1'b0;
  endtask

  `include "pmt_reset_watch.svh"

endmodule
