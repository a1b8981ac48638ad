// =============================================================================
// pmt_coi_decide.sv : record queue, beam-block queue and decision rules
// =============================================================================

module pmt_coi_decide
  import pmt_pkg::*;
  import pmt_coi_pkg::*;
(
    input  logic                         clk,
    input  logic                         reset,
    input  logic                         clearing,
    input  map_address_t                 clear_address,
    input  logic         [         31:0] decide_deadline,
    input  logic         [          1:0] time_shift,
    input  logic         [          3:0] trial_shift,
    input  logic         [NUM_BEAMS-1:0] beam_lost,
    input  logic         [NUM_BEAMS-1:0] beam_ahead,
    // Records and block ends taken from clustering
    input  logic                         record_take,
    input  record_t                      record,
    input  chain_t                       record_chain,
    input  logic                         done_take,
    input  beam_t                        done_beam,
    input  block_t                       done_block,
    // Decided beam-blocks and records, in order
    output logic                         item_valid,
    output item_t                        item,
    output logic                         item_lookup,
    output map_address_t                 item_address,
    input  logic                         item_pop,
    output logic                         queue_short,
    // ECC reports
    input  logic                         scrub_tick,
    output logic         [          2:0] ecc_corrected,
    output logic         [          2:0] ecc_uncorrectable
);

  // ---------------------------------------------------------------------------
  // Record queue
  // ---------------------------------------------------------------------------
  // The write port is registered. A record is read at the earliest three
  // cycles after it was taken, so the read never meets its own write.
  logic                         hold_write;
  logic                         hold_clear;
  logic    [HOLD_ADDRESS_W-1:0] hold_write_address;
  record_t                      hold_write_record;
  logic    [HOLD_ADDRESS_W-1:0] hold_write_pointer;
  logic    [HOLD_ADDRESS_W-1:0] hold_read_pointer;
  logic    [  HOLD_COUNT_W-1:0] hold_count;
  logic                         hold_read;
  record_t                      hold_read_data;
  logic                         hold_read_corrected;
  logic                         hold_read_uncorrectable;
  logic                         hold_scrub_corrected;
  logic                         hold_scrub_uncorrectable;

  always_ff @(posedge clk) begin
    if (reset) begin
      hold_write <= 1'b0;
      hold_clear <= 1'b0;
    end else begin
      hold_write <= record_take || (clearing && int'(clear_address) < HOLD_DEPTH);
      hold_clear <= clearing;
    end
  end

  always_ff @(posedge clk) begin
    hold_write_address <= clearing ? HOLD_ADDRESS_W'(clear_address) : hold_write_pointer;
    hold_write_record <= record;
    hold_write_record.coincidence_count <= 16'(record_chain);
  end

  pmt_ecc_ram #(
      .DATA_W($bits(record_t)),
      .DEPTH (HOLD_DEPTH)
  ) u_hold_ram (
      .clk                (clk),
      .reset              (reset),
      .write_enable       (hold_write),
      .write_address      (hold_write_address),
      .write_data         (hold_clear ? record_t'('0) : hold_write_record),
      .read_enable        (hold_read),
      .read_address       (hold_read_pointer),
      .read_data          (hold_read_data),
      .read_corrected     (hold_read_corrected),
      .read_uncorrectable (hold_read_uncorrectable),
      .scrub_tick         (scrub_tick),
      .scrub_corrected    (hold_scrub_corrected),
      .scrub_uncorrectable(hold_scrub_uncorrectable)
  );

  always_ff @(posedge clk) begin
    if (reset) begin
      hold_write_pointer <= '0;
      hold_read_pointer  <= '0;
      hold_count         <= '0;
    end else begin
      if (record_take) begin
        hold_write_pointer <= hold_write_pointer + 1'b1;
      end
      if (hold_read) begin
        hold_read_pointer <= hold_read_pointer + 1'b1;
      end
      hold_count <= hold_count + HOLD_COUNT_W'(record_take) - HOLD_COUNT_W'(hold_read);
    end
  end

  // ---------------------------------------------------------------------------
  // Beam-blocks
  // ---------------------------------------------------------------------------
  logic   [        STAMP_W-1:0] now;
  logic   [GROUP_RECORDS_W-1:0] pending_records;
  group_t                       done_group;
  group_t                       head;
  logic                         head_valid;
  logic                         head_damaged;
  logic                         group_pop;
  logic                         group_room;
  logic   [  GROUP_COUNT_W-1:0] group_count;
  logic                         group_corrected;
  logic                         group_uncorrectable;
  logic                         done_seen           [NUM_BEAMS];
  block_t                       last_done           [NUM_BEAMS];

  assign done_group = '{
          beam: done_beam,
          block: done_block,
          records: pending_records + GROUP_RECORDS_W'(record_take),
          stamp: now
      };

  always_ff @(posedge clk) begin
    if (reset) begin
      now             <= '0;
      pending_records <= '0;
      for (int b = 0; b < NUM_BEAMS; b++) begin
        done_seen[b] <= 1'b0;
        last_done[b] <= '0;
      end
    end else begin
      now <= now + 1'b1;
      if (done_take) begin
        pending_records      <= '0;
        done_seen[done_beam] <= 1'b1;
        last_done[done_beam] <= done_block;
      end else if (record_take) begin
        pending_records <= pending_records + 1'b1;
      end
    end
  end

  pmt_coi_block_queue #(
      .DEPTH(GROUP_DEPTH)
  ) u_group_queue (
      .clk              (clk),
      .reset            (reset),
      .clear_valid      (clearing && !reset),
      .clear_address    (clear_address),
      .in_valid         (done_take),
      .in_ready         (group_room),
      .in_data          (done_group),
      .out_valid        (head_valid),
      .out_ready        (group_pop),
      .out_data         (head),
      .out_damaged      (head_damaged),
      .count            (group_count),
      .scrub_tick       (scrub_tick),
      .ecc_corrected    (group_corrected),
      .ecc_uncorrectable(group_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Decision rules for the head beam-block
  // ---------------------------------------------------------------------------
  // The rules are registered, and a new head waits one cycle for them.
  logic                    decided_valid;
  block_t                  decided_block;
  logic    [NUM_BEAMS-1:0] beam_ready;
  logic                    rule_complete;
  logic                    rule_late;
  logic                    rule_deadline;
  logic                    rule_forced;
  logic                    head_settled;
  logic                    head_decided;
  reason_t                 head_reason;
  block_t                  late_distance;
  logic                    room_short;

  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      block_t distance;
      distance = last_done[b] - head.block;
      beam_ready[b] = beam_lost[b] || beam_ahead[b] ||
          (done_seen[b] && distance < BLOCK_W'(REACH_WINDOW));
    end
  end

  assign late_distance = decided_block - head.block;
  assign room_short = HOLD_COUNT_W'(HOLD_DEPTH) - hold_count < HOLD_COUNT_W'(HOLD_MARGIN) ||
      GROUP_COUNT_W'(GROUP_DEPTH) - group_count < GROUP_COUNT_W'(2);

  always_ff @(posedge clk) begin
    if (reset) begin
      rule_complete <= 1'b0;
      rule_late     <= 1'b0;
      rule_deadline <= 1'b0;
      rule_forced   <= 1'b0;
      head_settled  <= 1'b0;
      queue_short   <= 1'b0;
    end else begin
      rule_complete <= &beam_ready && !head_damaged;
      rule_late <= decided_valid && late_distance < BLOCK_W'(REACH_WINDOW) && !head_damaged;
      rule_deadline <= now - head.stamp >= decide_deadline && !head_damaged;
      rule_forced <= room_short || head_damaged;
      head_settled <= head_valid && !group_pop;
      queue_short <= room_short;
    end
  end

  assign head_decided = head_valid && head_settled &&
      (rule_complete || rule_late || rule_deadline || rule_forced);

  always_comb begin
    if (rule_complete) begin
      head_reason = REASON_COMPLETE;
    end else if (rule_late) begin
      head_reason = REASON_LATE;
    end else if (rule_deadline) begin
      head_reason = REASON_DEADLINE;
    end else begin
      head_reason = REASON_FORCED;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue of decided beam-blocks and their records
  // ---------------------------------------------------------------------------
  logic                           issue_room;
  logic                           issue_valid;
  logic                           issue_is_group;
  logic                           issue_damaged;
  reason_t                        issue_reason;
  beam_t                          issue_beam;
  block_t                         issue_block;
  logic    [ GROUP_RECORDS_W-1:0] records_left;
  beam_t                          group_beam;
  block_t                         group_block;
  logic                           group_damaged;
  logic                           prefetch_room;
  logic    [PREFETCH_COUNT_W-1:0] prefetch_count;

  assign issue_room = 32'(prefetch_count) + 32'(issue_valid) < PREFETCH_DEPTH;
  assign group_pop  = head_decided && records_left == '0 && issue_room;
  assign hold_read  = records_left != '0 && issue_room;

  always_ff @(posedge clk) begin
    if (reset) begin
      records_left  <= '0;
      issue_valid   <= 1'b0;
      decided_valid <= 1'b0;
      decided_block <= '0;
    end else begin
      issue_valid <= group_pop || hold_read;
      if (group_pop) begin
        records_left <= head.records;
        if (head_reason != REASON_LATE && !head_damaged) begin
          decided_valid <= 1'b1;
          decided_block <= head.block;
        end
      end else if (hold_read) begin
        records_left <= records_left - 1'b1;
      end
    end
  end

  // A damaged descriptor gives block 0 to its items, which are only logged
  always_ff @(posedge clk) begin
    if (group_pop) begin
      group_beam    <= head.beam;
      group_block   <= head_damaged ? '0 : head.block;
      group_damaged <= head_damaged;
    end
    issue_is_group <= group_pop;
    issue_reason   <= head_reason;
    issue_beam     <= group_pop ? head.beam : group_beam;
    issue_block    <= group_pop ? (head_damaged ? '0 : head.block) : group_block;
    issue_damaged  <= group_pop ? head_damaged : group_damaged;
  end

  // The record word arrives one cycle after its read. The cell address and
  // the lookup request also go into a narrow queue of their own, so that the
  // map's read port is not driven through the wide item multiplexer.
  typedef struct packed {
    logic         needed;
    map_address_t address;
  } lookup_t;

  item_t prefetch_in;
  lookup_t lookup_in;
  lookup_t lookup_head;
  logic [PREFETCH_COUNT_W-1:0] lookup_count;

  always_comb begin
    prefetch_in.is_group = issue_is_group;
    prefetch_in.reason = issue_reason;
    prefetch_in.lost = !issue_is_group && (hold_read_uncorrectable || issue_damaged);
    prefetch_in.beam = issue_beam;
    prefetch_in.block = issue_block;
    prefetch_in.record = hold_read_data;
    lookup_in.needed = !prefetch_in.is_group && !prefetch_in.lost;
    lookup_in.address = cell_address(
      hold_read_data.peak_seq[SAMPLE_INDEX_W+1:2],
      fine_trial_t'(hold_read_data.peak_trial),
      time_shift,
      trial_shift
    );
  end

  pmt_sync_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk      (clk),
      .reset    (reset),
      .in_valid (issue_valid),
      .in_ready (prefetch_room),
      .in_data  (prefetch_in),
      .out_valid(item_valid),
      .out_ready(item_pop),
      .out_data (item),
      .count    (prefetch_count)
  );

  pmt_sync_fifo #(
      .WIDTH($bits(lookup_t)),
      .DEPTH(PREFETCH_DEPTH)
  ) u_lookup_prefetch (
      .clk      (clk),
      .reset    (reset),
      .in_valid (issue_valid),
      // Pushed and popped with the item queue, so it has room whenever that
      // queue has, and its out_valid equals item_valid
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      .in_data  (lookup_in),
      .out_valid(),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_ready(item_pop),
      .out_data (lookup_head),
      .count    (lookup_count)
  );

  assign item_lookup = lookup_head.needed;
  assign item_address = lookup_head.address;

  // ---------------------------------------------------------------------------
  // ECC reports, one bit per source
  // ---------------------------------------------------------------------------
  assign ecc_corrected = {hold_read_corrected, hold_scrub_corrected, group_corrected};
  assign ecc_uncorrectable = {
    hold_read_uncorrectable, hold_scrub_uncorrectable, group_uncorrectable
  };

endmodule
