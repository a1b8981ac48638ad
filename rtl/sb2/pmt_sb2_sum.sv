// =============================================================================
// pmt_sb2_sum.sv : window cache, fine-trial lanes and output buffers
// =============================================================================

module pmt_sb2_sum (
    input logic clk,
    input logic reset,

    // Window cache writes
    input logic                            cache_write,
    input logic                            cache_upper,
    input logic [  pmt_pkg::SUBBAND_W+2:0] cache_address,
    input logic [pmt_pkg::DRAM_DATA_W-1:0] cache_data,

    // Window parameters
    input logic                          params_write,
    input logic [pmt_pkg::SUBBAND_W+1:0] params_address,
    input logic [                  35:0] params_data,

    // Slots from the issue side
    input  logic                                              slot_started[3],
    input  pmt_pkg::block_token_t                             slot_token  [3],
    input  logic                  [     pmt_pkg::GROUP_W-1:0] slot_group  [3],
    input  logic                  [pmt_pkg::NUM_SUBBANDS-1:0] slot_arrived[3],
    input  logic                  [pmt_pkg::NUM_SUBBANDS-1:0] slot_invalid[3],
    output logic                                              slot_free,
    output logic                  [                      1:0] free_slot,

    // Reset sweep
    input logic                          init_write,
    input logic [pmt_pkg::SUBBAND_W+2:0] init_address,

           pmt_fine_if.source fine,
    output logic              busy,

    // Events
    output logic                                         group_done,
    output logic                                         group_bad,
    output pmt_pkg::block_token_t                        group_token,
    output logic                  [pmt_pkg::GROUP_W-1:0] group_index,
    output logic                                         block_finished,
    output logic                                         finished_bank,
    output logic                                         cache_error_pulse,
    output logic                                         read_corrected,

    input  logic scrub_tick,
    output logic scrub_corrected,
    output logic scrub_uncorrectable
);
  import pmt_pkg::*;
  import pmt_sb_pkg::*;

  localparam int LANES = LANES2;
  localparam int CACHE_DEPTH = 8 * NUM_SUBBANDS;
  localparam int CACHE_ADDR_W = SUBBAND_W + 3;
  localparam int PARAMS_DEPTH = 4 * NUM_SUBBANDS;

  // ---------------------------------------------------------------------------
  // Window cache: bank b holds window positions b and b + 32
  // ---------------------------------------------------------------------------
  logic           [CACHE_ADDR_W-1:0] read_address [LANES];
  logic           [       LANES-1:0] read_enable;
  coarse_sample_t                    bank_data    [LANES];
  logic           [       LANES-1:0] bank_error;
  logic           [       LANES-1:0] bank_fixed;
  logic           [       LANES-1:0] scrub_fixed;
  logic           [       LANES-1:0] scrub_double;

  for (genvar bank = 0; bank < LANES; bank++) begin : g_cache
    logic                    bank_write;
    logic [CACHE_ADDR_W-1:0] bank_write_address;
    logic [            15:0] bank_write_data;

    assign bank_write         = init_write || (cache_write && cache_upper == (bank >= 16));
    assign bank_write_address = init_write ? init_address : cache_address;
    assign bank_write_data    = init_write ? '0 : cache_data[16*(bank%16)+:16];

    pmt_ecc_ram #(
        .DATA_W(16),
        .DEPTH (CACHE_DEPTH)
    ) u_cache (
        .clk                (clk),
        .reset              (reset),
        .write_enable       (bank_write),
        .write_address      (bank_write_address),
        .write_data         (bank_write_data),
        .read_enable        (read_enable[bank]),
        .read_address       (read_address[bank]),
        .read_data          (bank_data[bank]),
        .read_corrected     (bank_fixed[bank]),
        .read_uncorrectable (bank_error[bank]),
        .scrub_tick         (scrub_tick),
        .scrub_corrected    (scrub_fixed[bank]),
        .scrub_uncorrectable(scrub_double[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Window parameters: phase of the window start and the eight trial deltas
  // ---------------------------------------------------------------------------
  logic                 params_read;
  logic [SUBBAND_W+1:0] params_read_address;
  logic [         35:0] params_out;
  logic                 params_error;
  logic                 params_fixed;
  logic                 params_scrub_fixed;
  logic                 params_scrub_double;

  pmt_ecc_ram #(
      .DATA_W(36),
      .DEPTH (PARAMS_DEPTH)
  ) u_params (
      .clk                (clk),
      .reset              (reset),
      .write_enable       (init_write || params_write),
      .write_address      (init_write ? init_address[SUBBAND_W+2:1] : params_address),
      .write_data         (init_write ? '0 : params_data),
      .read_enable        (params_read),
      .read_address       (params_read_address),
      .read_data          (params_out),
      .read_corrected     (params_fixed),
      .read_uncorrectable (params_error),
      .scrub_tick         (scrub_tick),
      .scrub_corrected    (params_scrub_fixed),
      .scrub_uncorrectable(params_scrub_double)
  );

  assign scrub_corrected     = (|scrub_fixed) || params_scrub_fixed;
  assign scrub_uncorrectable = (|scrub_double) || params_scrub_double;

  // ---------------------------------------------------------------------------
  // Group sequencing, one trial of one subband per cycle
  // ---------------------------------------------------------------------------
  logic     [        1:0] slot;
  logic                   running;
  subband_t               subband;
  logic     [        2:0] trial;
  logic                   buffer;
  logic                   buffer_full     [2];
  logic                   loaded;
  logic     [SUBBAND_W:0] loaded_subband;
  logic                   just_read;
  logic                   loaded_error;
  logic     [       35:0] loaded_params;
  logic     [       35:0] params_now;
  logic     [        3:0] current_phase;
  logic     [       31:0] current_deltas;
  logic                   current_error;
  logic     [SUBBAND_W:0] need_subband;
  logic                   start;
  logic                   operate;
  logic                   last_operation;
  logic     [        3:0] phase;
  logic     [       31:0] deltas;
  logic                   operation_error;

  assign need_subband = (trial == '0) ? {1'b0, subband} : {1'b0, subband} + 1'b1;
  assign params_read  = running && need_subband < (SUBBAND_W + 1)'(NUM_SUBBANDS)
                        && slot_arrived[slot][need_subband[SUBBAND_W-1:0]]
                        && !(loaded && loaded_subband == need_subband);
  assign params_read_address = {slot, need_subband[SUBBAND_W-1:0]};

  assign start = !running && slot_started[slot] && !buffer_full[buffer];
  assign operate = running && (trial != '0 || (loaded && loaded_subband == {1'b0, subband}));
  assign last_operation = operate && subband == subband_t'(NUM_SUBBANDS - 1) && trial == 3'd7;

  // The RAM output is held only one cycle, because a scrub read may follow
  assign params_now = just_read ? params_out : loaded_params;
  assign phase = (trial == '0) ? params_now[35:32] : current_phase;
  assign deltas = (trial == '0) ? params_now[31:0] : current_deltas;
  assign operation_error = (trial == '0) ? (just_read ? params_error : loaded_error) : current_error;

  always_ff @(posedge clk) begin
    if (reset) begin
      slot           <= '0;
      running        <= 1'b0;
      subband        <= '0;
      trial          <= '0;
      buffer         <= 1'b0;
      loaded         <= 1'b0;
      loaded_subband <= '0;
      just_read      <= 1'b0;
      loaded_error   <= 1'b0;
      loaded_params  <= '0;
      current_phase  <= '0;
      current_deltas <= '0;
      current_error  <= 1'b0;
    end else begin
      just_read <= params_read;
      if (just_read) begin
        loaded_error  <= params_error;
        loaded_params <= params_out;
      end
      if (params_read) begin
        loaded         <= 1'b1;
        loaded_subband <= need_subband;
      end

      if (start) begin
        running <= 1'b1;
        subband <= '0;
        trial   <= '0;
        loaded  <= 1'b0;
      end else if (operate) begin
        trial <= trial + 1'b1;
        if (trial == '0) begin
          current_phase  <= params_now[35:32];
          current_deltas <= params_now[31:0];
          current_error  <= operation_error;
        end
        if (trial == 3'd7) begin
          subband <= subband + 1'b1;
          if (last_operation) begin
            running <= 1'b0;
            buffer  <= !buffer;
            slot    <= (slot == 2'd2) ? 2'd0 : slot + 1'b1;
          end
        end
      end
    end
  end

  assign slot_free = last_operation;
  assign free_slot = slot;
  assign busy      = operate;

  // Start position of the 32 lanes in the window for this trial
  logic [5:0] lane_start;

  always_comb begin
    lane_start = 6'(phase) + 6'd15 - 6'(deltas[4*trial+:4]);
    for (int bank = 0; bank < LANES; bank++) begin
      logic [4:0] lane;
      logic       upper;
      lane               = 5'(bank) - lane_start[4:0];
      upper              = lane_start + 6'(lane) >= 6'd32;
      read_enable[bank]  = operate;
      read_address[bank] = {slot, subband, upper};
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline: cache read, rotate and check, accumulate
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    logic       buffer;
    logic [2:0] trial;
    logic       first;
    logic       last;
    logic [4:0] lane_start;
    logic       invalid;
  } operation_t;

  operation_t     stage1;
  // The lane start is used in the first stage only
  /* verilator lint_off UNUSEDSIGNAL */
  operation_t     stage2;
  /* verilator lint_on UNUSEDSIGNAL */

  coarse_sample_t lane_value   [LANES];
  logic           lane_invalid;

  always_ff @(posedge clk) begin
    if (reset) begin
      stage1 <= '0;
    end else begin
      stage1.valid      <= operate;
      stage1.buffer     <= buffer;
      stage1.trial      <= trial;
      stage1.first      <= subband == '0;
      stage1.last       <= last_operation;
      stage1.lane_start <= lane_start[4:0];
      stage1.invalid    <= operation_error || slot_invalid[slot][subband];
    end
  end

  // Counts above 32 are corrupt data, not flagged data
  always_ff @(posedge clk) begin
    if (reset) begin
      stage2       <= '0;
      lane_invalid <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_value[lane] <= '0;
      end
    end else begin
      stage2       <= stage1;
      lane_invalid <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        coarse_sample_t value;
        value = bank_data[5'(lane)+stage1.lane_start];
        lane_value[lane] <= value;
        if (stage1.valid && value.count > 6'd32) begin
          lane_invalid <= 1'b1;
        end
      end
      if (stage1.valid && (|bank_error)) begin
        lane_invalid <= 1'b1;
      end
    end
  end

  assign cache_error_pulse = stage1.valid && (|bank_error);
  assign read_corrected    = (stage1.valid && (|bank_fixed)) || (just_read && params_fixed);

  // ---------------------------------------------------------------------------
  // Accumulators, two buffers of eight trials by 32 samples
  // ---------------------------------------------------------------------------
  fine_part_t                 accumulator   [2] [TRIALS_PER_GROUP][LANES];
  logic                       buffer_invalid[2];
  block_token_t               buffer_token  [2];
  logic         [GROUP_W-1:0] buffer_group  [2];
  logic                       output_buffer;
  logic         [        2:0] output_trial;
  logic         [        4:0] output_sample;
  logic                       output_load;
  logic                       output_end;

  always_ff @(posedge clk) begin
    if (stage2.valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        fine_part_t previous;
        fine_part_t next;
        previous   = stage2.first ? '0 : accumulator[stage2.buffer][stage2.trial][lane];
        next.total = previous.total + 15'($signed(lane_value[lane][15:6]));
        next.count = previous.count + 11'(lane_value[lane][5:0]);
        accumulator[stage2.buffer][stage2.trial][lane] <= next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int b = 0; b < 2; b++) begin
        buffer_full[b]    <= 1'b0;
        buffer_invalid[b] <= 1'b0;
        buffer_token[b]   <= '0;
        buffer_group[b]   <= '0;
      end
    end else begin
      if (start) begin
        buffer_invalid[buffer] <= 1'b0;
        buffer_token[buffer]   <= slot_token[slot];
        buffer_group[buffer]   <= slot_group[slot];
      end
      if (stage2.valid && (stage2.invalid || lane_invalid)) begin
        buffer_invalid[stage2.buffer] <= 1'b1;
      end
      if (stage2.valid && stage2.last) begin
        buffer_full[stage2.buffer] <= 1'b1;
      end
      if (output_load && output_end) begin
        buffer_full[output_buffer] <= 1'b0;
      end
    end
  end

  assign group_done  = stage2.valid && stage2.last;
  assign group_bad   = buffer_invalid[stage2.buffer] || stage2.invalid || lane_invalid;
  assign group_token = buffer_token[stage2.buffer];
  assign group_index = buffer_group[stage2.buffer];

  // ---------------------------------------------------------------------------
  // Output: trial by trial, sample by sample
  // ---------------------------------------------------------------------------
  logic                       fine_valid;
  fine_part_t                 output_part;
  block_token_t               output_token;
  logic         [GROUP_W-1:0] output_group;

  assign output_load  = buffer_full[output_buffer] && (!fine_valid || fine.ready);
  assign output_end   = output_trial == 3'd7 && output_sample == 5'd31;
  assign output_part  = accumulator[output_buffer][output_trial][output_sample];
  assign output_token = buffer_token[output_buffer];
  assign output_group = buffer_group[output_buffer];

  always_ff @(posedge clk) begin
    if (reset) begin
      output_buffer    <= 1'b0;
      output_trial     <= '0;
      output_sample    <= '0;
      fine_valid       <= 1'b0;
      fine.beam        <= '0;
      fine.block       <= '0;
      fine.bank        <= 1'b0;
      fine.epoch_start <= 1'b0;
      fine.trial       <= '0;
      fine.sample      <= '0;
      fine.value       <= '0;
      fine.first       <= 1'b0;
      fine.last        <= 1'b0;
    end else begin
      if (output_load) begin
        fine_valid       <= 1'b1;
        fine.beam        <= output_token.beam;
        fine.block       <= output_token.block;
        fine.bank        <= output_token.bank;
        fine.epoch_start <= output_token.epoch_start;
        fine.trial       <= {output_group, output_trial};
        fine.sample      <= output_sample;
        fine.first       <= output_group == '0 && output_trial == '0 && output_sample == '0;
        fine.last        <= output_group == GROUP_W'(NUM_GROUPS - 1) && output_end;
        if (buffer_invalid[output_buffer]) begin
          fine.value <= {1'b1, 26'd0};
        end else begin
          fine.value <= {1'b0, output_part.count, output_part.total};
        end
        output_sample <= output_sample + 1'b1;
        if (output_sample == 5'd31) begin
          output_trial <= output_trial + 1'b1;
        end
        if (output_end) begin
          output_buffer <= !output_buffer;
        end
      end else if (fine.ready) begin
        fine_valid <= 1'b0;
      end
    end
  end

  assign fine.valid     = !reset && fine_valid;
  assign block_finished = fine.valid && fine.ready && fine.last;
  assign finished_bank  = fine.bank;

endmodule
