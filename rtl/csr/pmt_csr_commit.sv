// =============================================================================
// pmt_csr_commit.sv : commit state and lock of the old bank
// =============================================================================

module pmt_csr_commit
  import pmt_pkg::*;
#(
    localparam int IN_FLIGHT_W = 16
) (
    input logic clk,
    input logic reset,
    // Commit
    input logic commit_accept,
    input logic accept_new_epoch,
    input logic commit_passed,
    output logic commit_applied,
    output logic commit_pending,
    output logic commit_new_epoch,
    output logic current_bank,
    output logic bank_locked,
    // Retirement at pmt_cnd
    input logic block_retired,
    input beam_t retired_beam,
    input logic retired_bank,
    // Slot tokens from pmt_rob to pmt_nrm
    input logic slot_valid,
    input logic slot_ready,
    input logic slot_bank,
    // Spectra from pmt_nrm to pmt_mem
    input logic spectrum_valid,
    input logic spectrum_ready,
    input logic spectrum_last,
    input beam_t spectrum_beam,
    input sample_index_t spectrum_index,
    input logic spectrum_epoch,
    input logic spectrum_bank
);

  localparam sample_index_t LAST_INDEX = '1;

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  assign commit_applied = commit_passed && commit_pending;

  always_ff @(posedge clk) begin
    if (reset) begin
      commit_pending   <= 1'b0;
      commit_new_epoch <= 1'b0;
      current_bank     <= 1'b0;
    end else begin
      if (commit_applied) begin
        commit_pending <= 1'b0;
        current_bank   <= !current_bank;
      end else if (commit_accept) begin
        commit_pending   <= 1'b1;
        commit_new_epoch <= accept_new_epoch;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Port taps
  // ---------------------------------------------------------------------------
  logic          slot_taken;
  logic          slot_held;
  logic          slot_held_bank;
  logic          spectrum_done;
  beam_t         spectrum_done_beam;
  sample_index_t spectrum_done_index;
  logic          spectrum_done_epoch;
  logic          spectrum_done_bank;
  logic          retired;
  logic          retired_tap_bank;

  always_ff @(posedge clk) begin
    if (reset) begin
      slot_taken    <= 1'b0;
      slot_held     <= 1'b0;
      spectrum_done <= 1'b0;
      retired       <= 1'b0;
    end else begin
      slot_taken    <= slot_valid && slot_ready;
      slot_held     <= slot_valid;
      spectrum_done <= spectrum_valid && spectrum_ready && spectrum_last;
      retired       <= block_retired;
    end
  end

  always_ff @(posedge clk) begin
    slot_held_bank      <= slot_bank;
    spectrum_done_beam  <= spectrum_beam;
    spectrum_done_index <= spectrum_index;
    spectrum_done_epoch <= spectrum_epoch;
    spectrum_done_bank  <= spectrum_bank;
    retired_tap_bank    <= retired_bank;
  end

  // ---------------------------------------------------------------------------
  // Beam-blocks in flight per bank
  // ---------------------------------------------------------------------------
  // A slot counts from pmt_rob until its spectrum reaches pmt_mem. There the
  // first spectrum of a beam-block carries the count on as the beam-block,
  // which counts until pmt_cnd retires it. A beam-block that a new block start
  // cuts short never reaches stage 1, so it leaves the count at that start.
  logic [  NUM_BEAMS-1:0] beam_started;
  logic [  NUM_BEAMS-1:0] block_open;
  logic [  NUM_BEAMS-1:0] open_bank;
  logic                   block_start;
  logic                   block_cut;
  logic [IN_FLIGHT_W-1:0] in_flight    [2];

  assign block_start = !beam_started[spectrum_done_beam] || spectrum_done_epoch ||
      spectrum_done_index == '0;
  assign block_cut = spectrum_done && block_start && block_open[spectrum_done_beam];

  always_ff @(posedge clk) begin
    if (reset) begin
      beam_started <= '0;
      block_open   <= '0;
      in_flight[0] <= '0;
      in_flight[1] <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        logic added;
        logic merged;
        logic cut;
        logic ended;
        added  = slot_taken && slot_held_bank == 1'(bank);
        merged = spectrum_done && !block_start && spectrum_done_bank == 1'(bank);
        cut    = block_cut && open_bank[spectrum_done_beam] == 1'(bank);
        ended  = retired && retired_tap_bank == 1'(bank);
        in_flight[bank] <= in_flight[bank] + IN_FLIGHT_W'(added) - IN_FLIGHT_W'(merged) -
            IN_FLIGHT_W'(cut) - IN_FLIGHT_W'(ended);
      end

      if (spectrum_done) begin
        beam_started[spectrum_done_beam] <= 1'b1;
        if (block_start) begin
          block_open[spectrum_done_beam] <= spectrum_done_index != LAST_INDEX;
        end else if (spectrum_done_index == LAST_INDEX) begin
          block_open[spectrum_done_beam] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (spectrum_done && block_start) begin
      open_bank[spectrum_done_beam] <= spectrum_done_bank;
    end
  end

  // ---------------------------------------------------------------------------
  // Drain of the old bank
  // ---------------------------------------------------------------------------
  // The counts lag the ports by two cycles, so the held slot and the commit
  // state are delayed to match. A fresh commit also blocks the check until its
  // own pending state has come through, after which the old bank is the
  // inactive one.
  logic [1:0] settling;
  logic       held_late;
  logic       held_late_bank;
  logic       old_bank;
  logic       old_bank_drained;

  always_ff @(posedge clk) begin
    if (reset) begin
      settling  <= '0;
      held_late <= 1'b0;
    end else begin
      settling  <= {settling[0], commit_pending || commit_accept};
      held_late <= slot_held;
    end
  end

  always_ff @(posedge clk) begin
    held_late_bank <= slot_held_bank;
  end

  assign old_bank = !current_bank;
  assign old_bank_drained = settling == '0 && in_flight[old_bank] == '0 &&
      !(held_late && held_late_bank == old_bank);

  // ---------------------------------------------------------------------------
  // Lock of the old bank
  // ---------------------------------------------------------------------------
  // Only the drain ends the lock. Retirements of the new bank prove nothing,
  // because a resynchronization below commit_block while the commit is
  // pending sends old-bank beam-blocks behind new-bank ones on the same beam.
  always_ff @(posedge clk) begin
    if (reset) begin
      bank_locked <= 1'b0;
    end else if (commit_accept) begin
      bank_locked <= 1'b1;
    end else if (old_bank_drained) begin
      bank_locked <= 1'b0;
    end
  end

endmodule
