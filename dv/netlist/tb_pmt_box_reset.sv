// =============================================================================
// tb_pmt_box_reset.sv : pmt_box netlist leaving reset from X
// =============================================================================

`timescale 1ns / 1ps

module tb_pmt_box_reset;

  localparam int RESET_CYCLES = 16;
  localparam int WATCH_CYCLES = 512;

  logic        clk = 1'b0;
  logic        reset = 1'b1;
  logic        fine_ready;
  logic        box_bank;
  logic [ 1:0] box_beam;
  logic [26:0] box_block;
  logic        box_epoch_start;
  logic        box_first;
  logic        box_last;
  logic [ 4:0] box_sample;
  logic [15:0] box_snr;
  logic        box_snr_valid;
  logic [ 6:0] box_trial;
  logic        box_valid;
  logic [ 7:0] box_valid_fraction;
  logic [ 2:0] box_width_index;
  logic [ 1:0] count_beam;
  logic [ 7:0] count_counter;
  logic        count_valid;
  logic [51:0] log_event_entry;
  logic        log_valid;
  logic [ 6:0] scrub_corrected;
  logic [ 6:0] scrub_uncorrectable;
  logic        cleared;

  always #1.25 clk = ~clk;

  // Every input is driven and idle, so only the flops start unknown
  pmt_box_netlist u_dut (
      .clk                  (clk),
      .reset                (reset),
      .cfg_search           ('0),
      .\fine.bank           (1'b0),
      .\fine.beam           ('0),
      .\fine.block          ('0),
      .\fine.epoch_start    (1'b0),
      .\fine.first          (1'b0),
      .\fine.last           (1'b0),
      .\fine.ready          (fine_ready),
      .\fine.sample         ('0),
      .\fine.trial          ('0),
      .\fine.valid          (1'b0),
      .\fine.value          ('0),
      .\box.bank            (box_bank),
      .\box.beam            (box_beam),
      .\box.block           (box_block),
      .\box.epoch_start     (box_epoch_start),
      .\box.first           (box_first),
      .\box.last            (box_last),
      .\box.ready           (1'b1),
      .\box.sample          (box_sample),
      .\box.snr             (box_snr),
      .\box.snr_valid       (box_snr_valid),
      .\box.trial           (box_trial),
      .\box.valid           (box_valid),
      .\box.valid_fraction  (box_valid_fraction),
      .\box.width_index     (box_width_index),
      .\count.beam          (count_beam),
      .\count.counter       (count_counter),
      .\count.valid         (count_valid),
      .\log.event_entry     (log_event_entry),
      .\log.ready           (1'b1),
      .\log.valid           (log_valid),
      .\scrub.corrected     (scrub_corrected),
      .\scrub.tick          (1'b0),
      .\scrub.uncorrectable (scrub_uncorrectable),
      .cleared              (cleared)
  );

  // Control outputs: handshakes, strobes and status, not the fields that a valid qualifies
  wire [18:0] control = {
    fine_ready, box_valid, count_valid, log_valid, scrub_corrected, scrub_uncorrectable, cleared
  };

  task automatic show_unknown();
    if ((^fine_ready) === 1'bx) $display("  fine.ready unknown: %b", fine_ready);
    if ((^box_valid) === 1'bx) $display("  box.valid unknown: %b", box_valid);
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
