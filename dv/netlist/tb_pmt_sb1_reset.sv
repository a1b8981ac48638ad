// =============================================================================
// tb_pmt_sb1_reset.sv : pmt_sb1 netlist leaving reset from X
// =============================================================================

`timescale 1ns / 1ps

module tb_pmt_sb1_reset;

  localparam int RESET_CYCLES = 16;
  localparam int WATCH_CYCLES = 512;

  logic         clk = 1'b0;
  logic         reset = 1'b1;
  logic         token_ready;
  logic [  1:0] tile_read_req_beam;
  logic [ 31:0] tile_read_req_seq;
  logic         tile_read_req_tile;
  logic         tile_read_req_valid;
  logic [  1:0] series_write_beam;
  logic [ 26:0] series_write_block;
  logic [255:0] series_write_data;
  logic         series_write_last;
  logic [  2:0] series_write_subband;
  logic [  6:0] series_write_trial;
  logic         series_write_valid;
  logic [ 30:0] done_token;
  logic         done_valid;
  logic         plan_table_bank_busy;
  logic         plan_table_load_error;
  logic [ 31:0] plan_table_plan_cost;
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
  pmt_sb1_netlist u_dut (
      .clk                       (clk),
      .reset                     (reset),
      .\token.ready              (token_ready),
      .\token.token              ('0),
      .\token.valid              (1'b0),
      .\tile_read.req_beam       (tile_read_req_beam),
      .\tile_read.req_ready      (1'b1),
      .\tile_read.req_seq        (tile_read_req_seq),
      .\tile_read.req_tile       (tile_read_req_tile),
      .\tile_read.req_valid      (tile_read_req_valid),
      .\tile_read.rsp_data       ('0),
      .\tile_read.rsp_invalid    (1'b0),
      .\tile_read.rsp_last       (1'b0),
      .\tile_read.rsp_valid      (1'b0),
      .\series_write.beam        (series_write_beam),
      .\series_write.block       (series_write_block),
      .\series_write.data        (series_write_data),
      .\series_write.last        (series_write_last),
      .\series_write.ready       (1'b1),
      .\series_write.subband     (series_write_subband),
      .\series_write.trial       (series_write_trial),
      .\series_write.valid       (series_write_valid),
      .\done.ready               (1'b1),
      .\done.token               (done_token),
      .\done.valid               (done_valid),
      .\plan_table.active_bank   (1'b0),
      .\plan_table.bank_busy     (plan_table_bank_busy),
      .\plan_table.load_error    (plan_table_load_error),
      .\plan_table.plan_cost     (plan_table_plan_cost),
      .\plan_table.write_address ('0),
      .\plan_table.write_bank    (1'b0),
      .\plan_table.write_data    ('0),
      .\plan_table.write_valid   (1'b0),
      .\count.beam               (count_beam),
      .\count.counter            (count_counter),
      .\count.valid              (count_valid),
      .\log.event_entry          (log_event_entry),
      .\log.ready                (1'b1),
      .\log.valid                (log_valid),
      .\scrub.corrected          (scrub_corrected),
      .\scrub.tick               (1'b0),
      .\scrub.uncorrectable      (scrub_uncorrectable),
      .cleared                   (cleared)
  );

  // Control outputs: handshakes, strobes and status, not the fields that a valid qualifies
  wire [54:0] control = {
    token_ready,
    tile_read_req_valid,
    series_write_valid,
    done_valid,
    plan_table_bank_busy,
    plan_table_load_error,
    plan_table_plan_cost,
    count_valid,
    log_valid,
    scrub_corrected,
    scrub_uncorrectable,
    cleared
  };

  task automatic show_unknown();
    if ((^token_ready) === 1'bx) $display("  token.ready unknown: %b", token_ready);
    if ((^tile_read_req_valid) === 1'bx)
      $display("  tile_read.req_valid unknown: %b", tile_read_req_valid);
    if ((^series_write_valid) === 1'bx)
      $display("  series_write.valid unknown: %b", series_write_valid);
    if ((^done_valid) === 1'bx) $display("  done.valid unknown: %b", done_valid);
    if ((^plan_table_bank_busy) === 1'bx)
      $display("  plan_table.bank_busy unknown: %b", plan_table_bank_busy);
    if ((^plan_table_load_error) === 1'bx)
      $display("  plan_table.load_error unknown: %b", plan_table_load_error);
    if ((^plan_table_plan_cost) === 1'bx)
      $display("  plan_table.plan_cost unknown: %b", plan_table_plan_cost);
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
