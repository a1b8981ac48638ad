// =============================================================================
// tb_detect_chain.sv : pmt_box and pmt_cnd back to back against both models
// =============================================================================

module tb_detect_chain;
  import pmt_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic        clk = 1'b0;
  logic        reset;
  cfg_search_t cfg_search [2];

  always #1 clk = ~clk;

  pmt_fine_if fine ();
  pmt_box_if box ();
  pmt_record_if record ();
  pmt_offer_if offer ();
  pmt_count_if count ();
  pmt_count_if box_count ();
  pmt_log_if log ();
  pmt_log_if box_log ();
  pmt_scrub_if scrub ();
  pmt_scrub_if box_scrub ();

  pmt_box u_box (
      .clk       (clk),
      .reset     (reset),
      .cfg_search(cfg_search),
      .fine      (fine),
      .box       (box),
      .count     (box_count),
      .log       (box_log),
      .scrub     (box_scrub)
  );

  assign box_log.ready  = 1'b1;
  assign box_scrub.tick = scrub.tick;

  pmt_cnd dut (
      .clk       (clk),
      .reset     (reset),
      .cfg_search(cfg_search),
      .box       (box),
      .record    (record),
      .offer     (offer),
      .count     (count),
      .log       (log),
      .scrub     (scrub)
  );

  logic stimulus_taken;
  assign stimulus_taken = fine.valid && fine.ready;

  task automatic stop_stimulus();
    fine.valid <= 1'b0;
  endtask

  `include "cnd_tb_shared.svh"

  task automatic drive_result(input string line);
    int f[11];
    fine_sample_t value;
    if ($sscanf(
            line,
            "S %d %d %d %d %d %d %d %d %d %d %d",
            f[0],
            f[1],
            f[2],
            f[3],
            f[4],
            f[5],
            f[6],
            f[7],
            f[8],
            f[9],
            f[10]
        ) != 11) begin
      fail({"bad stimulus line ", line});
    end
    while (!full_rate && $urandom_range(
        15
    ) == 0) begin
      fine.valid <= 1'b0;
      @(negedge clk);
    end
    value.sum = 15'(f[6]);
    value.count = 11'(f[7]);
    value.invalid = f[8][0];
    fine.valid       <= 1'b1;
    fine.beam        <= beam_t'(f[0]);
    fine.block       <= block_t'(f[1]);
    fine.bank        <= f[2][0];
    fine.epoch_start <= f[3][0];
    fine.trial       <= fine_trial_t'(f[4]);
    fine.sample      <= sample_index_t'(f[5]);
    fine.value       <= value;
    fine.first       <= f[9][0];
    fine.last        <= f[10][0];
    do @(negedge clk); while (!fired);
    if (first_cycle < 0) first_cycle = cycle;
    results_sent++;
    if (f[10] != 0) blocks_sent++;
  endtask

endmodule
