// =============================================================================
// tb_pmt_nrm_reset.sv : pmt_nrm netlist leaving reset from X
// =============================================================================

`timescale 1ns / 1ps

module tb_pmt_nrm_reset;

  localparam int RESET_CYCLES = 16;
  localparam int WATCH_CYCLES = 512;

  logic         clk = 1'b0;
  logic         reset = 1'b1;
  logic [  6:0] slot_free_buffer;
  logic         slot_free_valid;
  logic [  6:0] slot_read_buffer;
  logic         slot_read_valid;
  logic [  4:0] slot_read_word;
  logic         slot_ready;
  logic         spectrum_bank;
  logic [  1:0] spectrum_beam;
  logic [255:0] spectrum_data;
  logic         spectrum_epoch_start;
  logic         spectrum_invalid;
  logic         spectrum_last;
  logic [ 31:0] spectrum_seq;
  logic         spectrum_valid;
  logic [  1:0] count_beam;
  logic [  7:0] count_counter;
  logic         count_valid;
  logic [ 51:0] log_event_entry;
  logic         log_valid;
  logic [  6:0] scrub_corrected;
  logic [  6:0] scrub_uncorrectable;
  logic         cleared;

  always #1.25 clk = ~clk;

  // Every input is driven and idle, so only the flops start unknown
  pmt_nrm_netlist u_dut (
      .clk                   (clk),
      .reset                 (reset),
      .cfg_search            ('0),
      .\slot.free_buffer     (slot_free_buffer),
      .\slot.free_valid      (slot_free_valid),
      .\slot.read_buffer     (slot_read_buffer),
      .\slot.read_data       ('0),
      .\slot.read_data_valid (1'b0),
      .\slot.read_error      (1'b0),
      .\slot.read_valid      (slot_read_valid),
      .\slot.read_word       (slot_read_word),
      .\slot.ready           (slot_ready),
      .\slot.token           ('0),
      .\slot.valid           (1'b0),
      .\spectrum.bank        (spectrum_bank),
      .\spectrum.beam        (spectrum_beam),
      .\spectrum.data        (spectrum_data),
      .\spectrum.epoch_start (spectrum_epoch_start),
      .\spectrum.invalid     (spectrum_invalid),
      .\spectrum.last        (spectrum_last),
      .\spectrum.ready       (1'b1),
      .\spectrum.seq         (spectrum_seq),
      .\spectrum.valid       (spectrum_valid),
      .\count.beam           (count_beam),
      .\count.counter        (count_counter),
      .\count.valid          (count_valid),
      .\log.event_entry      (log_event_entry),
      .\log.ready            (1'b1),
      .\log.valid            (log_valid),
      .\scrub.corrected      (scrub_corrected),
      .\scrub.tick           (1'b0),
      .\scrub.uncorrectable  (scrub_uncorrectable),
      .cleared               (cleared)
  );

  // Control outputs: handshakes, strobes and status, not the fields that a valid qualifies
  wire [20:0] control = {
    slot_free_valid,
    slot_read_valid,
    slot_ready,
    spectrum_valid,
    count_valid,
    log_valid,
    scrub_corrected,
    scrub_uncorrectable,
    cleared
  };

  task automatic show_unknown();
    if ((^slot_free_valid) === 1'bx) $display("  slot.free_valid unknown: %b", slot_free_valid);
    if ((^slot_read_valid) === 1'bx) $display("  slot.read_valid unknown: %b", slot_read_valid);
    if ((^slot_ready) === 1'bx) $display("  slot.ready unknown: %b", slot_ready);
    if ((^spectrum_valid) === 1'bx) $display("  spectrum.valid unknown: %b", spectrum_valid);
    if ((^count_valid) === 1'bx) $display("  count.valid unknown: %b", count_valid);
    if ((^log_valid) === 1'bx) $display("  log.valid unknown: %b", log_valid);
    if ((^scrub_corrected) === 1'bx) $display("  scrub.corrected unknown: %b", scrub_corrected);
    if ((^scrub_uncorrectable) === 1'bx)
      $display("  scrub.uncorrectable unknown: %b", scrub_uncorrectable);
    if ((^cleared) === 1'bx) $display("  cleared unknown: %b", cleared);
  endtask

  task automatic release_reset();
    reset <= 1'b0;
  endtask

  `include "pmt_reset_watch.svh"

endmodule
