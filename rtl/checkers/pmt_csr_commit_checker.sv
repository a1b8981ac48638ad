// =============================================================================
// pmt_csr_commit_checker.sv : bank lock counts of the register block
// =============================================================================

module pmt_csr_commit_checker
  import pmt_pkg::*;
#(
    parameter int IN_FLIGHT_W = 16
) (
    input logic                            clk,
    input logic                            reset,
    input logic          [IN_FLIGHT_W-1:0] in_flight          [2],
    input logic                            commit_pending,
    input logic                            current_bank,
    input logic                            bank_locked,
    input logic                            old_bank_drained,
    input logic                            slot_valid,
    input logic                            slot_bank,
    input logic                            spectrum_done,
    input beam_t                           spectrum_done_beam,
    input sample_index_t                   spectrum_done_index,
    input logic                            spectrum_done_bank,
    input logic                            block_start,
    input logic          [  NUM_BEAMS-1:0] open_bank,
    input logic                            block_retired,
    input beam_t                           retired_beam,
    input logic                            retired_bank
);

  localparam int QUEUE_DEPTH = 16;
  localparam int QUEUE_INDEX_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = QUEUE_INDEX_W + 1;

  // ---------------------------------------------------------------------------
  // In-flight counts
  // ---------------------------------------------------------------------------
  // A retirement or merge without its slot would wrap a count past zero, which
  // the top bit shows long before any real pipeline could fill it
  bank0_count_never_wraps :
  assert property (@(posedge clk) disable iff (reset) !in_flight[0][IN_FLIGHT_W-1]);

  bank1_count_never_wraps :
  assert property (@(posedge clk) disable iff (reset) !in_flight[1][IN_FLIGHT_W-1]);

  // ---------------------------------------------------------------------------
  // Lock
  // ---------------------------------------------------------------------------
  locked_while_pending :
  assert property (@(posedge clk) disable iff (reset) commit_pending |-> bank_locked);

  inactive_bank_idle_while_unlocked :
  assert property (@(posedge clk) disable iff (reset)
                   !bank_locked |-> in_flight[!current_bank] == '0);

  inactive_slot_only_while_locked :
  assert property (@(posedge clk) disable iff (reset)
                   slot_valid && slot_bank != current_bank |-> bank_locked);

  lock_ends_once_drained :
  assert property (@(posedge clk) disable iff (reset)
                   bank_locked && old_bank_drained |=> !bank_locked);

  // ---------------------------------------------------------------------------
  // Spectra seen at pmt_mem
  // ---------------------------------------------------------------------------
  // pmt_mem starts a block at any break in sequence, which the count cannot
  // see, so a spectrum that starts no beam-block must follow its predecessor
  sample_index_t last_index[NUM_BEAMS];

  always_ff @(posedge clk) begin
    if (spectrum_done) begin
      last_index[spectrum_done_beam] <= spectrum_done_index;
    end
  end

  spectrum_continues_block :
  assert property (@(posedge clk) disable iff (reset)
                   spectrum_done && !block_start |->
                   spectrum_done_index == last_index[spectrum_done_beam] + 1'b1);

  // ---------------------------------------------------------------------------
  // Beam-blocks from pmt_mem to retirement
  // ---------------------------------------------------------------------------
  // Every beam-block that completes at pmt_mem retires in pmt_cnd in order per
  // beam and under the bank it was counted in, and nothing else retires
  logic                     completes;
  logic                     completing_bank;
  logic [  QUEUE_DEPTH-1:0] done_banks      [NUM_BEAMS];
  logic [QUEUE_COUNT_W-1:0] done_count      [NUM_BEAMS];

  assign completes = spectrum_done && spectrum_done_index == '1;
  assign completing_bank = block_start ? spectrum_done_bank : open_bank[spectrum_done_beam];

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int beam = 0; beam < NUM_BEAMS; beam++) begin
        done_count[beam] <= '0;
      end
    end else begin
      for (int beam = 0; beam < NUM_BEAMS; beam++) begin
        logic                     push;
        logic                     pop;
        logic [  QUEUE_DEPTH-1:0] banks;
        logic [QUEUE_COUNT_W-1:0] count;
        push  = completes && spectrum_done_beam == beam_t'(beam);
        pop   = block_retired && retired_beam == beam_t'(beam) && done_count[beam] != '0;
        banks = done_banks[beam];
        count = done_count[beam];
        if (pop) begin
          banks = banks >> 1;
          count = count - 1'b1;
        end
        if (push && count < QUEUE_COUNT_W'(QUEUE_DEPTH)) begin
          banks[count[QUEUE_INDEX_W-1:0]] = completing_bank;
          count                           = count + 1'b1;
        end
        done_banks[beam] <= banks;
        done_count[beam] <= count;
      end
    end
  end

  retirement_follows_block :
  assert property (@(posedge clk) disable iff (reset)
                   block_retired |-> done_count[retired_beam] != '0);

  retirement_keeps_block_bank :
  assert property (@(posedge clk) disable iff (reset)
                   block_retired && done_count[retired_beam] != '0 |->
                   retired_bank == done_banks[retired_beam][0]);

  completed_blocks_within_depth :
  assert property (@(posedge clk) disable iff (reset)
                   completes |-> done_count[spectrum_done_beam] < QUEUE_COUNT_W'(QUEUE_DEPTH));

endmodule
