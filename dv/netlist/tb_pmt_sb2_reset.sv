// =============================================================================
// tb_pmt_sb2_reset.sv : pmt_sb2 netlist leaving reset from X
// =============================================================================

`timescale 1ns / 1ps

module tb_pmt_sb2_reset;

  localparam int RESET_CYCLES = 16;
  localparam int WATCH_CYCLES = 512;

  logic        clk = 1'b0;
  logic        reset = 1'b1;
  logic        token_ready;
  logic [ 1:0] window_read_req_beam;
  logic [ 2:0] window_read_req_beats;
  logic [31:0] window_read_req_first_seq;
  logic [ 2:0] window_read_req_subband;
  logic [ 7:0] window_read_req_tag;
  logic [ 6:0] window_read_req_trial;
  logic        window_read_req_valid;
  logic        fine_bank;
  logic [ 1:0] fine_beam;
  logic [26:0] fine_block;
  logic        fine_epoch_start;
  logic        fine_first;
  logic        fine_last;
  logic [ 4:0] fine_sample;
  logic [ 6:0] fine_trial;
  logic        fine_valid;
  logic [26:0] fine_value;
  logic [30:0] done_token;
  logic        done_valid;
  logic        delay_table_bank_busy;
  logic        delay_table_load_error;
  logic [31:0] delay_table_plan_cost;
  logic [ 1:0] count_beam;
  logic [ 7:0] count_counter;
  logic        count_valid;
  logic [51:0] log_event_entry;
  logic        log_valid;
  logic [ 6:0] scrub_corrected;
  logic [ 6:0] scrub_uncorrectable;
  logic        busy;
  logic        cleared;

  always #1.25 clk = ~clk;

  // Every input is driven and idle, so only the flops start unknown
  pmt_sb2_netlist u_dut (
      .clk                        (clk),
      .reset                      (reset),
      .cfg_memory                 ('0),
      .\token.ready               (token_ready),
      .\token.token               ('0),
      .\token.valid               (1'b0),
      .\window_read.req_beam      (window_read_req_beam),
      .\window_read.req_beats     (window_read_req_beats),
      .\window_read.req_first_seq (window_read_req_first_seq),
      .\window_read.req_ready     (1'b1),
      .\window_read.req_subband   (window_read_req_subband),
      .\window_read.req_tag       (window_read_req_tag),
      .\window_read.req_trial     (window_read_req_trial),
      .\window_read.req_valid     (window_read_req_valid),
      .\window_read.rsp_data      ('0),
      .\window_read.rsp_invalid   (1'b0),
      .\window_read.rsp_last      (1'b0),
      .\window_read.rsp_tag       ('0),
      .\window_read.rsp_valid     (1'b0),
      .\fine.bank                 (fine_bank),
      .\fine.beam                 (fine_beam),
      .\fine.block                (fine_block),
      .\fine.epoch_start          (fine_epoch_start),
      .\fine.first                (fine_first),
      .\fine.last                 (fine_last),
      .\fine.ready                (1'b1),
      .\fine.sample               (fine_sample),
      .\fine.trial                (fine_trial),
      .\fine.valid                (fine_valid),
      .\fine.value                (fine_value),
      .\done.ready                (1'b1),
      .\done.token                (done_token),
      .\done.valid                (done_valid),
      .\delay_table.active_bank   (1'b0),
      .\delay_table.bank_busy     (delay_table_bank_busy),
      .\delay_table.load_error    (delay_table_load_error),
      .\delay_table.plan_cost     (delay_table_plan_cost),
      .\delay_table.write_address ('0),
      .\delay_table.write_bank    (1'b0),
      .\delay_table.write_data    ('0),
      .\delay_table.write_valid   (1'b0),
      .\count.beam                (count_beam),
      .\count.counter             (count_counter),
      .\count.valid               (count_valid),
      .\log.event_entry           (log_event_entry),
      .\log.ready                 (1'b1),
      .\log.valid                 (log_valid),
      .\scrub.corrected           (scrub_corrected),
      .\scrub.tick                (1'b0),
      .\scrub.uncorrectable       (scrub_uncorrectable),
      .busy                       (busy),
      .cleared                    (cleared)
  );

  // Control outputs: handshakes, strobes and status, not the fields that a valid qualifies
  wire [55:0] control = {
    token_ready,
    window_read_req_valid,
    fine_valid,
    done_valid,
    delay_table_bank_busy,
    delay_table_load_error,
    delay_table_plan_cost,
    count_valid,
    log_valid,
    scrub_corrected,
    scrub_uncorrectable,
    busy,
    cleared
  };

  task automatic show_unknown();
    if ((^token_ready) === 1'bx) $display("  token.ready unknown: %b", token_ready);
    if ((^window_read_req_valid) === 1'bx)
      $display("  window_read.req_valid unknown: %b", window_read_req_valid);
    if ((^fine_valid) === 1'bx) $display("  fine.valid unknown: %b", fine_valid);
    if ((^done_valid) === 1'bx) $display("  done.valid unknown: %b", done_valid);
    if ((^delay_table_bank_busy) === 1'bx)
      $display("  delay_table.bank_busy unknown: %b", delay_table_bank_busy);
    if ((^delay_table_load_error) === 1'bx)
      $display("  delay_table.load_error unknown: %b", delay_table_load_error);
    if ((^delay_table_plan_cost) === 1'bx)
      $display("  delay_table.plan_cost unknown: %b", delay_table_plan_cost);
    if ((^count_valid) === 1'bx) $display("  count.valid unknown: %b", count_valid);
    if ((^log_valid) === 1'bx) $display("  log.valid unknown: %b", log_valid);
    if ((^scrub_corrected) === 1'bx) $display("  scrub.corrected unknown: %b", scrub_corrected);
    if ((^scrub_uncorrectable) === 1'bx)
      $display("  scrub.uncorrectable unknown: %b", scrub_uncorrectable);
    if ((^busy) === 1'bx) $display("  busy unknown: %b", busy);
    if ((^cleared) === 1'bx) $display("  cleared unknown: %b", cleared);
  endtask

  task automatic release_reset();
    reset <= 1'b0;
  endtask

  `include "pmt_reset_watch.svh"

endmodule
