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

    // Read port, shared with the join while an event is clustered
    input  logic     [OPEN_CLUSTERS-1:0] read_select,
    output cluster_t                     selected,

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
  // Read port
  // ---------------------------------------------------------------------------
  // The outside selects are idle while an event is clustered, so an OR of the
  // two selects is enough and keeps the join select one gate from the mux
  logic [OPEN_CLUSTERS-1:0] port_select;

  assign port_select = join_select | (event_valid ? '0 : read_select);

  always_comb begin
    selected = '0;
    for (int i = 0; i < OPEN_CLUSTERS; i++) begin
      selected = selected | (slots[i] & {$bits(cluster_t) {port_select[i]}});
    end
  end

  // ---------------------------------------------------------------------------
  // Joined cluster, formed once from the selected slot
  // ---------------------------------------------------------------------------
  // The sequence comparisons are made in every slot beside the match, so that
  // only their result bits pass the read port. Compared after the port they
  // would put two 32-bit carry chains in series on the path of the join.
  cluster_t joined;

  always_comb begin
    joined = selected;
    if ((earlier_start & join_select) != '0) begin
      joined.start_seq = event_entry.start_seq;
    end
    if ((later_end & join_select) != '0) begin
      joined.end_seq = event_entry.peak_seq;
    end
    if (event_entry.trial < selected.trial_first) begin
      joined.trial_first = event_entry.trial;
    end
    if (event_entry.trial > selected.trial_last) begin
      joined.trial_last = event_entry.trial;
    end
    if (event_entry.snr > selected.snr) begin
      joined.peak_seq    = event_entry.peak_seq;
      joined.peak_trial  = event_entry.trial;
      joined.width_index = event_entry.width_index;
      joined.snr         = event_entry.snr;
    end
    if (selected.member_count != 16'hFFFF) begin
      joined.member_count = selected.member_count + 1'b1;
    end
    if (event_entry.fraction < selected.min_fraction) begin
      joined.min_fraction = event_entry.fraction;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot written this cycle
  // ---------------------------------------------------------------------------
  cluster_t                     opened;
  cluster_t                     write_value;
  logic     [OPEN_CLUSTERS-1:0] write_select;

  always_comb begin
    opened = '{
        state: CLUSTER_OPEN,
        continuation: closed_match != '0,
        start_seq: event_entry.start_seq,
        end_seq: event_entry.peak_seq,
        peak_seq: event_entry.peak_seq,
        trial_first: event_entry.trial,
        trial_last: event_entry.trial,
        peak_trial: event_entry.trial,
        width_index: event_entry.width_index,
        snr: event_entry.snr,
        member_count: 16'd1,
        min_fraction: event_entry.fraction,
        chain: parent_chain
    };
    if (load) begin
      write_value = load_value;
    end else if (open_match == '0) begin
      write_value = opened;
    end else begin
      write_value = joined;
    end
    for (int i = 0; i < OPEN_CLUSTERS; i++) begin
      write_select[i] = (load && int'(load_index) == i) || allocate_select[i] || join_select[i];
    end
  end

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
      if (write_select[i]) begin
        content[i] <= write_value;
      end else if (release_select[i] && !slots[i].continuation) begin
        content[i].chain <= release_chain;
      end
    end
  end

endmodule
