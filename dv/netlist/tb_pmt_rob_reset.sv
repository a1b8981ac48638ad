// =============================================================================
// tb_pmt_rob_reset.sv : pmt_rob netlist leaving reset from X
// =============================================================================

`timescale 1ns / 1ps

module tb_pmt_rob_reset;

  localparam int RESET_CYCLES = 16;
  localparam int WATCH_CYCLES = 512;

  logic        clk = 1'b0;
  logic        reset = 1'b1;
  logic        commit_passed;
  logic [ 3:0] beam_lost;
  logic [ 3:0] beam_ahead;
  logic [63:0] slot_read_data;
  logic        slot_read_data_valid;
  logic        slot_read_error;
  logic [44:0] slot_token;
  logic        slot_valid;
  logic [ 1:0] count_beam;
  logic [ 7:0] count_counter;
  logic        count_valid;
  logic [51:0] log_event_entry;
  logic        log_valid;
  logic [ 6:0] scrub_corrected;
  logic [ 6:0] scrub_uncorrectable;

  always #1.25 clk = ~clk;

  // Every input is driven and idle, so only the flops start unknown
  pmt_rob_netlist u_dut (
      .clk                   (clk),
      .reset                 (reset),
      .cfg_reorder           ('0),
      .commit_pending        (1'b0),
      .commit_block          ('0),
      .commit_new_epoch      (1'b0),
      .current_bank          (1'b0),
      .commit_passed         (commit_passed),
      .beam_lost             (beam_lost),
      .beam_ahead            (beam_ahead),
      .\pkt.beam             ('0),
      .\pkt.channel_block    (1'b0),
      .\pkt.done             (1'b0),
      .\pkt.good             (1'b0),
      .\pkt.seq              ('0),
      .\pkt.start            (1'b0),
      .\pkt.word             ('0),
      .\pkt.word_valid       (1'b0),
      .\slot.free_buffer     ('0),
      .\slot.free_valid      (1'b0),
      .\slot.read_buffer     ('0),
      .\slot.read_data       (slot_read_data),
      .\slot.read_data_valid (slot_read_data_valid),
      .\slot.read_error      (slot_read_error),
      .\slot.read_valid      (1'b0),
      .\slot.read_word       ('0),
      .\slot.ready           (1'b1),
      .\slot.token           (slot_token),
      .\slot.valid           (slot_valid),
      .\count.beam           (count_beam),
      .\count.counter        (count_counter),
      .\count.valid          (count_valid),
      .\log.event_entry      (log_event_entry),
      .\log.ready            (1'b1),
      .\log.valid            (log_valid),
      .\scrub.corrected      (scrub_corrected),
      .\scrub.tick           (1'b0),
      .\scrub.uncorrectable  (scrub_uncorrectable)
  );

  // Control outputs: handshakes, strobes and status, not the fields that a valid qualifies
  wire [27:0] control = {
    commit_passed,
    beam_lost,
    beam_ahead,
    slot_read_data_valid,
    slot_read_error,
    slot_valid,
    count_valid,
    log_valid,
    scrub_corrected,
    scrub_uncorrectable
  };

  task automatic show_unknown();
    if ((^commit_passed) === 1'bx) $display("  commit_passed unknown: %b", commit_passed);
    if ((^beam_lost) === 1'bx) $display("  beam_lost unknown: %b", beam_lost);
    if ((^beam_ahead) === 1'bx) $display("  beam_ahead unknown: %b", beam_ahead);
    if ((^slot_read_data_valid) === 1'bx)
      $display("  slot.read_data_valid unknown: %b", slot_read_data_valid);
    if ((^slot_read_error) === 1'bx) $display("  slot.read_error unknown: %b", slot_read_error);
    if ((^slot_valid) === 1'bx) $display("  slot.valid unknown: %b", slot_valid);
    if ((^count_valid) === 1'bx) $display("  count.valid unknown: %b", count_valid);
    if ((^log_valid) === 1'bx) $display("  log.valid unknown: %b", log_valid);
    if ((^scrub_corrected) === 1'bx) $display("  scrub.corrected unknown: %b", scrub_corrected);
    if ((^scrub_uncorrectable) === 1'bx)
      $display("  scrub.uncorrectable unknown: %b", scrub_uncorrectable);
  endtask

  task automatic release_reset();
    reset <= 1'b0;
  endtask

  `include "pmt_reset_watch.svh"

endmodule
