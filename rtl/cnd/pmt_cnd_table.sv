// =============================================================================
// pmt_cnd_table.sv : open-cluster slots of the loaded beam
// =============================================================================

module pmt_cnd_table
  import pmt_pkg::*;
(
    input logic clk,
    input logic reset,

    // Event to cluster
    input  logic           event_valid,
    input  cluster_event_t event_entry,
    output logic           event_opened,
    output logic           event_continuation,
    output logic           event_dropped,

    // Restore of one slot
    input logic                                 load,
    input logic     [$clog2(OPEN_CLUSTERS)-1:0] load_index,
    input cluster_t                             load_value,

    // End-of-block steps
    input logic                     free_closed,
    input logic                     close,
    input logic [OPEN_CLUSTERS-1:0] close_mask,
    input logic                     free_all,

    // Chain number of a released head
    input logic   [OPEN_CLUSTERS-1:0] release_select,
    input chain_t                     release_chain,

    output cluster_t slots[OPEN_CLUSTERS]
);

  cluster_state_t state  [OPEN_CLUSTERS];
  cluster_t       content[OPEN_CLUSTERS];

  always_comb begin
    for (int i = 0; i < OPEN_CLUSTERS; i++) begin
      slots[i]       = content[i];
      slots[i].state = state[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Match every slot in parallel
  // ---------------------------------------------------------------------------
  logic [OPEN_CLUSTERS-1:0] open_match;
  logic [OPEN_CLUSTERS-1:0] closed_match;
  logic [OPEN_CLUSTERS-1:0] is_free;
  logic [OPEN_CLUSTERS-1:0] is_closed;
  logic [OPEN_CLUSTERS-1:0] earlier_start;
  logic [OPEN_CLUSTERS-1:0] later_end;
  logic [OPEN_CLUSTERS-1:0] brighter;

  always_comb begin
    for (int i = 0; i < OPEN_CLUSTERS; i++) begin
      logic time_match;
      logic trial_match;
      time_match = $signed(slots[i].end_seq - event_entry.start_limit) >= 0 &&
          $signed(event_entry.end_limit - slots[i].start_seq) >= 0;
      trial_match = event_entry.trial_low <= $signed(18'(slots[i].trial_last)) &&
          event_entry.trial_high >= $signed(18'(slots[i].trial_first));
      open_match[i] = time_match && trial_match && slots[i].state == CLUSTER_OPEN;
      closed_match[i] = time_match && trial_match && slots[i].state == CLUSTER_CLOSED;
      is_free[i] = slots[i].state == CLUSTER_FREE;
      is_closed[i] = slots[i].state == CLUSTER_CLOSED;
      earlier_start[i] = $signed(event_entry.start_seq - slots[i].start_seq) < 0;
      later_end[i] = $signed(event_entry.peak_seq - slots[i].end_seq) > 0;
      brighter[i] = event_entry.snr > slots[i].snr;
    end
  end

  // ---------------------------------------------------------------------------
  // Join the lowest matching open slot, else take the lowest free or closed slot
  // ---------------------------------------------------------------------------
  function automatic logic [OPEN_CLUSTERS-1:0] lowest(input logic [OPEN_CLUSTERS-1:0] request);
    return request & (~request + 1'b1);
  endfunction

  logic   [OPEN_CLUSTERS-1:0] join_select;
  logic   [OPEN_CLUSTERS-1:0] allocate_select;
  logic   [OPEN_CLUSTERS-1:0] parent_select;
  chain_t                     parent_chain;

  always_comb begin
    join_select     = '0;
    allocate_select = '0;
    if (event_valid) begin
      if (open_match != '0) begin
        join_select = lowest(open_match);
      end else if (is_free != '0) begin
        allocate_select = lowest(is_free);
      end else begin
        allocate_select = lowest(is_closed);
      end
    end
  end

  // Parent of a continuation
  always_comb begin
    parent_select = lowest(closed_match);
    parent_chain  = '0;
    for (int i = 0; i < OPEN_CLUSTERS; i++) begin
      parent_chain = parent_chain | (slots[i].chain & {$bits(chain_t) {parent_select[i]}});
    end
  end

  assign event_opened       = allocate_select != '0;
  assign event_continuation = allocate_select != '0 && closed_match != '0;
  assign event_dropped      = event_valid && open_match == '0 && is_free == '0 && is_closed == '0;

  // ---------------------------------------------------------------------------
  // Slot updates
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      for (int i = 0; i < OPEN_CLUSTERS; i++) begin
        state[i] <= CLUSTER_FREE;
      end
    end else begin
      for (int i = 0; i < OPEN_CLUSTERS; i++) begin
        if (free_all) begin
          state[i] <= CLUSTER_FREE;
        end else if (load && int'(load_index) == i) begin
          state[i] <= load_value.state;
        end else if (allocate_select[i]) begin
          state[i] <= CLUSTER_OPEN;
        end else if (close && close_mask[i]) begin
          state[i] <= CLUSTER_CLOSED;
        end else if (free_closed && is_closed[i]) begin
          state[i] <= CLUSTER_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < OPEN_CLUSTERS; i++) begin
      if (load && int'(load_index) == i) begin
        content[i].continuation <= load_value.continuation;
        content[i].start_seq    <= load_value.start_seq;
        content[i].end_seq      <= load_value.end_seq;
        content[i].peak_seq     <= load_value.peak_seq;
        content[i].trial_first  <= load_value.trial_first;
        content[i].trial_last   <= load_value.trial_last;
        content[i].peak_trial   <= load_value.peak_trial;
        content[i].width_index  <= load_value.width_index;
        content[i].snr          <= load_value.snr;
        content[i].member_count <= load_value.member_count;
        content[i].min_fraction <= load_value.min_fraction;
        content[i].chain        <= load_value.chain;
      end else if (allocate_select[i]) begin
        content[i].continuation <= closed_match != '0;
        content[i].start_seq    <= event_entry.start_seq;
        content[i].end_seq      <= event_entry.peak_seq;
        content[i].peak_seq     <= event_entry.peak_seq;
        content[i].trial_first  <= event_entry.trial;
        content[i].trial_last   <= event_entry.trial;
        content[i].peak_trial   <= event_entry.trial;
        content[i].width_index  <= event_entry.width_index;
        content[i].snr          <= event_entry.snr;
        content[i].member_count <= 16'd1;
        content[i].min_fraction <= event_entry.fraction;
        content[i].chain        <= parent_chain;
      end else if (release_select[i] && !slots[i].continuation) begin
        content[i].chain <= release_chain;
      end else if (join_select[i]) begin
        if (earlier_start[i]) begin
          content[i].start_seq <= event_entry.start_seq;
        end
        if (later_end[i]) begin
          content[i].end_seq <= event_entry.peak_seq;
        end
        if (event_entry.trial < slots[i].trial_first) begin
          content[i].trial_first <= event_entry.trial;
        end
        if (event_entry.trial > slots[i].trial_last) begin
          content[i].trial_last <= event_entry.trial;
        end
        if (brighter[i]) begin
          content[i].peak_seq    <= event_entry.peak_seq;
          content[i].peak_trial  <= event_entry.trial;
          content[i].width_index <= event_entry.width_index;
          content[i].snr         <= event_entry.snr;
        end
        if (slots[i].member_count != 16'hFFFF) begin
          content[i].member_count <= slots[i].member_count + 1'b1;
        end
        if (event_entry.fraction < slots[i].min_fraction) begin
          content[i].min_fraction <= event_entry.fraction;
        end
      end
    end
  end

endmodule
