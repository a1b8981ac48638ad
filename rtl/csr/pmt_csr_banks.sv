// =============================================================================
// pmt_csr_banks.sv : search banks, channel masks and binding table
// =============================================================================

module pmt_csr_banks
  import pmt_pkg::*;
  import pmt_csr_map_pkg::*;
(
    input  logic               clk,
    input  logic               reset,
    input  logic        [ 5:0] word_address,
    input  logic        [31:0] write_data,
    input  logic               search_write,
    input  logic               mask_write,
    input  logic               binding_write,
    output cfg_search_t        cfg_search   [              2],
    output binding_t           bindings     [BINDING_ENTRIES],
    output logic        [31:0] search_view,
    output logic        [31:0] mask_view,
    output logic        [31:0] binding_view
);

  // ---------------------------------------------------------------------------
  // Address fields
  // ---------------------------------------------------------------------------
  logic       search_bank;
  logic [2:0] search_register;
  logic       mask_bank;
  logic [4:0] mask_word;
  logic [3:0] binding_entry;
  logic [1:0] binding_register;

  assign search_register  = word_address[2:0];
  assign search_bank      = word_address[3];
  assign mask_word        = word_address[4:0];
  assign mask_bank        = word_address[5];
  assign binding_entry    = word_address[5:2];
  assign binding_register = word_address[1:0];

  // ---------------------------------------------------------------------------
  // Read views
  // ---------------------------------------------------------------------------
  always_comb begin
    cfg_search_t bank;
    bank = cfg_search[search_bank];
    case (search_register)
      3'd0: begin
        search_view = {
          15'h0,
          bank.normalize.zero_dm_enable,
          1'b0,
          bank.normalize.clip_level,
          bank.normalize.variance_shift,
          bank.normalize.mean_shift
        };
      end
      3'd1: search_view = {bank.detect.trigger_threshold, bank.detect.candidate_threshold};
      3'd2: begin
        search_view = {
          18'h0, bank.detect.hold_limit, bank.detect.baseline_shift, bank.detect.min_valid_fraction
        };
      end
      3'd3: search_view = {8'h0, bank.detect.cluster_time_gap, bank.detect.cluster_trial_gap};
      3'd4: search_view = bank.normalize.initial_variance;
      default: search_view = {bank.detect.variance_reset, bank.detect.mean_reset};
    endcase
  end

  always_comb begin
    mask_view = '0;
    for (int word = 0; word < MASK_WORDS; word++) begin
      if (mask_word == 5'(unsigned'(word))) begin
        mask_view = cfg_search[mask_bank].normalize.channel_mask[32*word+:32];
      end
    end
  end

  always_comb begin
    binding_t entry;
    entry = bindings[binding_entry];
    case (binding_register)
      2'd0: binding_view = entry.source_mac[31:0];
      2'd1: binding_view = {16'h0, entry.source_mac[47:32]};
      2'd2: binding_view = {20'h0, entry.vid};
      default: binding_view = {entry.valid, 15'h0, entry.beam_last, entry.beam_first};
    endcase
  end

  // ---------------------------------------------------------------------------
  // Search banks and channel masks
  // ---------------------------------------------------------------------------
  // Each bank and entry is written under its own constant index. A write
  // through the address index made synthesis build a mux of the whole array
  // for every field.
  always_ff @(posedge clk) begin
    if (reset) begin
      for (int bank = 0; bank < 2; bank++) begin
        cfg_search[bank]                            <= '0;
        cfg_search[bank].normalize.mean_shift       <= RESET_MEAN_SHIFT;
        cfg_search[bank].normalize.variance_shift   <= RESET_VARIANCE_SHIFT;
        cfg_search[bank].normalize.clip_level       <= RESET_CLIP_LEVEL;
        cfg_search[bank].detect.candidate_threshold <= RESET_CANDIDATE_THRESHOLD;
        cfg_search[bank].detect.trigger_threshold   <= RESET_TRIGGER_THRESHOLD;
        cfg_search[bank].detect.min_valid_fraction  <= RESET_MIN_VALID_FRACTION;
        cfg_search[bank].detect.baseline_shift      <= RESET_BASELINE_SHIFT;
        cfg_search[bank].detect.hold_limit          <= RESET_HOLD_LIMIT;
        cfg_search[bank].detect.cluster_trial_gap   <= RESET_CLUSTER_TRIAL_GAP;
        cfg_search[bank].detect.cluster_time_gap    <= RESET_CLUSTER_TIME_GAP;
        cfg_search[bank].detect.mean_reset          <= RESET_MEAN_RESET;
        cfg_search[bank].detect.variance_reset      <= RESET_VARIANCE_RESET;
        cfg_search[bank].normalize.initial_variance <= RESET_INITIAL_VARIANCE;
      end
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        if (search_write && search_bank == 1'(bank)) begin
          case (search_register)
            3'd0: begin
              cfg_search[bank].normalize.mean_shift     <= write_data[3:0];
              cfg_search[bank].normalize.variance_shift <= write_data[7:4];
              cfg_search[bank].normalize.clip_level     <= write_data[14:8];
              cfg_search[bank].normalize.zero_dm_enable <= write_data[16];
            end
            3'd1: begin
              cfg_search[bank].detect.candidate_threshold <= signed'(write_data[15:0]);
              cfg_search[bank].detect.trigger_threshold   <= signed'(write_data[31:16]);
            end
            3'd2: begin
              cfg_search[bank].detect.min_valid_fraction <= write_data[7:0];
              cfg_search[bank].detect.baseline_shift     <= write_data[11:8];
              cfg_search[bank].detect.hold_limit         <= write_data[13:12];
            end
            3'd3: begin
              cfg_search[bank].detect.cluster_trial_gap <= write_data[15:0];
              cfg_search[bank].detect.cluster_time_gap  <= write_data[23:16];
            end
            3'd4: cfg_search[bank].normalize.initial_variance <= write_data;
            default: begin
              cfg_search[bank].detect.mean_reset     <= write_data[15:0];
              cfg_search[bank].detect.variance_reset <= write_data[31:16];
            end
          endcase
        end

        for (int word = 0; word < MASK_WORDS; word++) begin
          if (mask_write && mask_bank == 1'(bank) && mask_word == 5'(unsigned'(word))) begin
            cfg_search[bank].normalize.channel_mask[32*word+:32] <= write_data;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Binding table
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < BINDING_ENTRIES; entry++) begin
      if (reset) begin
        bindings[entry] <= '0;
      end else if (binding_write && binding_entry == 4'(unsigned'(entry))) begin
        case (binding_register)
          2'd0: bindings[entry].source_mac[31:0] <= write_data;
          2'd1: bindings[entry].source_mac[47:32] <= write_data[15:0];
          2'd2: bindings[entry].vid <= write_data[11:0];
          default: begin
            bindings[entry].beam_first <= write_data[7:0];
            bindings[entry].beam_last  <= write_data[15:8];
            bindings[entry].valid      <= write_data[31];
          end
        endcase
      end
    end
  end

endmodule
