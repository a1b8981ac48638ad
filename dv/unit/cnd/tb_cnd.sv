// =============================================================================
// tb_cnd.sv : pmt_cnd against the clustering reference model vectors
// =============================================================================

module tb_cnd;
  import pmt_pkg::*;

  // The longest case runs for 115,000 cycles (cnd_basic)
  localparam int WATCHDOG_CYCLES = 400_000;

  logic        clk = 1'b0;
  logic        reset;
  cfg_search_t cfg_search [2];

  always #1 clk = ~clk;

  pmt_box_if box ();
  pmt_record_if record ();
  pmt_offer_if offer ();
  pmt_count_if count ();
  pmt_log_if log ();
  pmt_scrub_if scrub ();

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
  assign stimulus_taken = box.valid && box.ready;

  task automatic stop_stimulus();
    box.valid <= 1'b0;
  endtask

  `include "cnd_tb_shared.svh"

  task automatic drive_result(input string line);
    int f[12];
    if ($sscanf(
            line,
            "S %d %d %d %d %d %d %d %d %d %d %d %d",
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
            f[10],
            f[11]
        ) != 12) begin
      fail({"bad stimulus line ", line});
    end
    while (!full_rate && $urandom_range(
        15
    ) == 0) begin
      box.valid <= 1'b0;
      @(negedge clk);
    end
    box.valid          <= 1'b1;
    box.beam           <= beam_t'(f[0]);
    box.block          <= block_t'(f[1]);
    box.bank           <= f[2][0];
    box.epoch_start    <= f[3][0];
    box.trial          <= fine_trial_t'(f[4]);
    box.sample         <= sample_index_t'(f[5]);
    box.width_index    <= width_index_t'(f[6]);
    box.snr            <= snr_t'(f[7]);
    box.snr_valid      <= f[8][0];
    box.valid_fraction <= 8'(f[9]);
    box.first          <= f[10][0];
    box.last           <= f[11][0];
    do @(negedge clk); while (!fired);
    if (first_cycle < 0) first_cycle = cycle;
    results_sent++;
    if (f[11] != 0) blocks_sent++;
  endtask

endmodule
