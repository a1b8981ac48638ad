// =============================================================================
// pmt_cnd_release.sv : records and trigger offers of closing clusters
// =============================================================================

module pmt_cnd_release
  import pmt_pkg::*;
#(
    parameter  int OUTPUT_DEPTH = 4,
    localparam int COUNT_W      = $clog2(OUTPUT_DEPTH + 1)
) (
    input  logic                         clk,
    input  logic                         reset,
    // Closing slot
    input  logic                         emit,
    // A closing slot is OPEN by rule, so its state field is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cluster_t                     emit_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  beam_t                        table_beam,
    input  snr_t                         trigger_threshold,
    input  logic                         event_dropped,
    output chain_t                       release_chain,
    // Queue state
    output logic                         record_room,
    output logic                         offer_room,
    output logic           [COUNT_W-1:0] record_count,
    output logic           [COUNT_W-1:0] offer_count,
    // Record port
    output logic                         record_valid,
    input  logic                         record_ready,
    output chain_t                       record_chain,
    output record_t                      record_entry,
    // Offer port
    output logic                         offer_valid,
    input  logic                         offer_ready,
    output trigger_offer_t               offer_entry
);

  logic                  table_full_mark[NUM_BEAMS];
  logic           [15:0] record_sequence[NUM_BEAMS];
  logic                  triggered;
  record_t               record_in;
  chain_t                chain_in;
  trigger_offer_t        offer_in;

  assign release_chain = record_sequence[table_beam];

  // ---------------------------------------------------------------------------
  // Record and offer fields
  // ---------------------------------------------------------------------------
  assign triggered = emit_slot.snr >= trigger_threshold;

  always_comb begin
    record_in                                 = '0;
    record_in.peak_seq                        = emit_slot.peak_seq;
    record_in.start_seq                       = emit_slot.start_seq;
    record_in.end_seq                         = emit_slot.end_seq;
    record_in.peak_trial                      = 16'(emit_slot.peak_trial);
    record_in.trial_first                     = 16'(emit_slot.trial_first);
    record_in.trial_last                      = 16'(emit_slot.trial_last);
    record_in.snr                             = $unsigned(emit_slot.snr);
    record_in.beam                            = 8'(table_beam);
    record_in.width_index                     = 8'(emit_slot.width_index);
    record_in.min_valid_fraction              = emit_slot.min_fraction;
    record_in.member_count                    = emit_slot.member_count;
    record_in.record_sequence                 = record_sequence[table_beam];
    record_in.flags[RECORD_FLAG_CONTINUATION] = emit_slot.continuation;
    record_in.flags[RECORD_FLAG_TRIGGERED]    = triggered;
    record_in.flags[RECORD_FLAG_SATURATED]    = emit_slot.snr == 16'sh7FFF;
    record_in.flags[RECORD_FLAG_TABLE_FULL]   = table_full_mark[table_beam];
  end

  assign chain_in = emit_slot.continuation ? emit_slot.chain : record_sequence[table_beam];

  assign offer_in = '{
          beam: table_beam,
          peak_seq: emit_slot.peak_seq,
          peak_trial: emit_slot.peak_trial,
          width_index: emit_slot.width_index,
          snr: emit_slot.snr
      };

  // ---------------------------------------------------------------------------
  // Output queues
  // ---------------------------------------------------------------------------
  pmt_sync_fifo #(
      .WIDTH($bits(chain_t) + $bits(record_t)),
      .DEPTH(OUTPUT_DEPTH)
  ) u_record_queue (
      .clk      (clk),
      .reset    (reset),
      .in_valid (emit),
      .in_ready (record_room),
      .in_data  ({chain_in, record_in}),
      .out_valid(record_valid),
      .out_ready(record_ready),
      .out_data ({record_chain, record_entry}),
      .count    (record_count)
  );

  pmt_sync_fifo #(
      .WIDTH($bits(trigger_offer_t)),
      .DEPTH(OUTPUT_DEPTH)
  ) u_offer_queue (
      .clk      (clk),
      .reset    (reset),
      .in_valid (emit && triggered),
      .in_ready (offer_room),
      .in_data  (offer_in),
      .out_valid(offer_valid),
      .out_ready(offer_ready),
      .out_data (offer_entry),
      .count    (offer_count)
  );

  // ---------------------------------------------------------------------------
  // Per-beam record state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        table_full_mark[b] <= 1'b0;
        record_sequence[b] <= '0;
      end
    end else begin
      if (event_dropped) begin
        table_full_mark[table_beam] <= 1'b1;
      end else if (emit) begin
        table_full_mark[table_beam] <= 1'b0;
      end
      if (emit) begin
        record_sequence[table_beam] <= record_sequence[table_beam] + 1'b1;
      end
    end
  end

endmodule
