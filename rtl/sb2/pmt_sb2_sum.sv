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
    output pmt_pkg::block_token_t                        error_token,
    output logic                                         block_finished,
    output logic                                         finished_bank,
    output logic                                         error_pulse,
    output logic                                         read_corrected,

    input  logic                                     scrub_tick,
    output logic [pmt_sb_pkg::SUM_SCRUB_SOURCES-1:0] scrub_corrected,
    output logic [pmt_sb_pkg::SUM_SCRUB_SOURCES-1:0] scrub_uncorrectable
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
  // RAM 2h + u holds half h of banks 16u to 16u + 15, one granule per bank, so
  // a response beat fills one word and every operation reads the same word of
  // all four RAMs.
  localparam int CACHE_RAMS = 4;
  localparam int BEAT_BANKS = LANES / 2;
  localparam int SAMPLE_W = $bits(coarse_sample_t);
  localparam int PIECE_W = pmt_secded_pkg::code_width(SAMPLE_W);
  localparam int WORD_W = BEAT_BANKS * PIECE_W;

  logic           [      WORD_W-1:0] beat_code;
  logic           [      WORD_W-1:0] write_code;
  logic           [      WORD_W-1:0] cache_code          [CACHE_RAMS];
  logic           [       LANES-1:0] read_upper;
  logic           [       LANES-1:0] upper1;
  coarse_sample_t                    bank_data           [     LANES];
  logic           [       LANES-1:0] bank_error;
  logic           [       LANES-1:0] bank_fixed;
  logic           [CACHE_ADDR_W-2:0] operation_address;
  logic           [CACHE_ADDR_W-2:0] cache_read_address;
  logic           [CACHE_ADDR_W-2:0] cache_write_address;
  logic           [CACHE_ADDR_W-2:0] user_write_address;
  logic           [     PIECE_W-1:0] bank_code           [     LANES];
  logic           [  CACHE_RAMS-1:0] ram_write;
  logic                              user_write;
  logic                              operate;

  // Scrub signals
  typedef enum logic [1:0] {
    SCRUB_IDLE,
    SCRUB_PENDING,
    SCRUB_CHECK
  } scrub_state_t;

  scrub_state_t                    scrub_state;
  logic         [CACHE_ADDR_W-2:0] scrub_address;
  logic                            scrub_half;
  logic                            scrub_retry;
  logic         [             1:0] scrub_written;
  logic                            scrub_read;
  logic                            scrub_check;
  logic                            scrub_write;
  logic                            scrub_advance;
  logic         [             1:0] column_fixed;
  logic         [             1:0] column_double;
  logic         [             1:0] needs_fix;
  logic         [             1:0] fix_ram;
  logic         [             1:0] fix_left;
  logic         [ DRAM_DATA_W-1:0] fix_data;

  assign user_write = init_write || cache_write;
  assign user_write_address = init_write ? init_address[CACHE_ADDR_W-1:1] :
                                           cache_address[CACHE_ADDR_W-1:1];
  assign cache_write_address = user_write ? user_write_address : scrub_address;
  assign cache_read_address = operate ? operation_address : scrub_address;

  // Write-back data is the corrected half word, coded by the beat encoders
  always_comb begin
    for (int bank = 0; bank < BEAT_BANKS; bank++) begin
      fix_data[SAMPLE_W*bank+:SAMPLE_W] = fix_ram[1] ? bank_data[BEAT_BANKS+bank] : bank_data[bank];
    end
  end

  for (genvar bank = 0; bank < BEAT_BANKS; bank++) begin : g_encode
    pmt_secded_enc #(
        .DATA_W(SAMPLE_W)
    ) u_encoder (
        .data(user_write ? cache_data[SAMPLE_W*bank+:SAMPLE_W] : fix_data[SAMPLE_W*bank+:SAMPLE_W]),
        .codeword(beat_code[PIECE_W*bank+:PIECE_W])
    );
  end

  assign write_code = init_write ? '0 : beat_code;

  for (genvar ram = 0; ram < CACHE_RAMS; ram++) begin : g_cache
    logic ram_read;

    assign ram_write[ram] = init_write
                            || (cache_write && cache_address[0] == 1'(ram / 2)
                                && cache_upper == 1'(ram % 2))
                            || (scrub_write && scrub_half == 1'(ram / 2) && fix_ram[ram%2]);
    assign ram_read = operate || scrub_read;

    pmt_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(CACHE_DEPTH / 2)
    ) u_ram (
        .clk          (clk),
        .write_enable (ram_write[ram]),
        .write_address(cache_write_address),
        .write_data   (write_code),
        .read_enable  (ram_read),
        .read_address (cache_read_address),
        .read_data    (cache_code[ram])
    );
  end

  // Each bank decodes its granule from the half it reads
  always_ff @(posedge clk) begin
    if (reset) begin
      upper1 <= '0;
    end else if (operate) begin
      upper1 <= read_upper;
    end else if (scrub_read) begin
      upper1 <= {LANES{scrub_half}};
    end
  end

  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
    assign bank_code[bank] = cache_code[2*upper1[bank]+bank/BEAT_BANKS][PIECE_W*(bank%BEAT_BANKS)+:PIECE_W];

    pmt_secded_dec #(
        .DATA_W(SAMPLE_W)
    ) u_decoder (
        .codeword     (bank_code[bank]),
        .data         (bank_data[bank]),
        .corrected    (bank_fixed[bank]),
        .uncorrectable(bank_error[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Window cache scrub through the lane decoders
  // ---------------------------------------------------------------------------
  // A step reads one word of all four RAMs in a free cycle and checks half h
  // of every bank, which is the whole word of RAMs 2h and 2h + 1. A word with
  // a corrected granule and no double error is written back through the beat
  // encoders, one RAM per cycle, and the word is read again before the second
  // write-back.
  assign scrub_read  = (scrub_state == SCRUB_PENDING) && !operate && !user_write;
  assign scrub_check = scrub_state == SCRUB_CHECK;

  for (genvar column = 0; column < 2; column++) begin : g_scrub_column
    assign column_fixed[column]  = |bank_fixed[BEAT_BANKS*column+:BEAT_BANKS];
    assign column_double[column] = |bank_error[BEAT_BANKS*column+:BEAT_BANKS];
  end

  assign needs_fix = scrub_check ? (column_fixed & ~column_double & ~scrub_written) : '0;
  assign fix_ram = needs_fix[0] ? 2'b01 : needs_fix & 2'b10;
  assign fix_left = needs_fix & ~fix_ram;
  assign scrub_write = (|needs_fix) && !user_write;
  assign scrub_advance = (scrub_check && !(|needs_fix)) || (scrub_write && !(|fix_left));

  always_ff @(posedge clk) begin
    if (reset) begin
      scrub_state   <= SCRUB_IDLE;
      scrub_address <= '0;
      scrub_half    <= 1'b0;
      scrub_retry   <= 1'b0;
      scrub_written <= '0;
    end else begin
      case (scrub_state)
        SCRUB_IDLE: begin
          if (scrub_tick) begin
            scrub_state <= SCRUB_PENDING;
          end
        end
        SCRUB_PENDING: begin
          if (scrub_read) begin
            scrub_state <= SCRUB_CHECK;
          end
        end
        default: begin
          if (scrub_advance) begin
            scrub_state   <= SCRUB_IDLE;
            scrub_retry   <= 1'b0;
            scrub_written <= '0;
            scrub_half    <= !scrub_half;
            if (scrub_half) begin
              scrub_address <= scrub_address + 1'b1;
            end
          end else begin
            scrub_state <= SCRUB_PENDING;
            scrub_retry <= 1'b1;
            if (scrub_write) begin
              scrub_written <= scrub_written | fix_ram;
            end
          end
        end
      endcase
    end
  end

  for (genvar ram = 0; ram < CACHE_RAMS; ram++) begin : g_scrub_report
    assign scrub_corrected[ram] = scrub_check && !scrub_retry && scrub_half == 1'(ram / 2)
                                  && column_fixed[ram%2];
    assign scrub_uncorrectable[ram] = scrub_check && !scrub_retry && scrub_half == 1'(ram / 2)
                                      && column_double[ram%2];
  end

  // ---------------------------------------------------------------------------
  // Window parameters: phase of the window start and the eight trial deltas
  // ---------------------------------------------------------------------------
  logic                 params_read;
  logic [SUBBAND_W+1:0] params_read_address;
  logic [         35:0] params_out;
  logic                 params_error;
  logic                 params_fixed;

  // Placed on a register-file macro although it is small, because in flops
  // its write decode and read select cost about 9,000 cells
  pmt_ecc_ram #(
      .DATA_W        (36),
      .DEPTH         (PARAMS_DEPTH),
      .MACRO_MIN_BITS(0)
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
      .scrub_corrected    (scrub_corrected[CACHE_RAMS]),
      .scrub_uncorrectable(scrub_uncorrectable[CACHE_RAMS])
  );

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
      lane             = 5'(bank) - lane_start[4:0];
      read_upper[bank] = lane_start + 6'(lane) >= 6'd32;
    end
  end

  assign operation_address = {slot, subband};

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

  // Rotation of the banks into lane order in five shift stages
  coarse_sample_t rotated[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      rotated[lane] = bank_data[lane];
    end
    for (int stage = 0; stage < 5; stage++) begin
      coarse_sample_t shifted[LANES];
      for (int lane = 0; lane < LANES; lane++) begin
        shifted[lane] = rotated[(lane+(1<<stage))%LANES];
      end
      if (stage1.lane_start[stage]) begin
        rotated = shifted;
      end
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
        lane_value[lane] <= rotated[lane];
        if (stage1.valid && rotated[lane].count > 6'd32) begin
          lane_invalid <= 1'b1;
        end
      end
      if (stage1.valid && (|bank_error)) begin
        lane_invalid <= 1'b1;
      end
    end
  end

  logic accumulator_corrected;
  logic accumulator_error;

  assign error_pulse = (stage1.valid && (|bank_error)) || accumulator_error;
  assign read_corrected = (stage1.valid && (|bank_fixed)) || (just_read && params_fixed)
                          || accumulator_corrected;

  // ---------------------------------------------------------------------------
  // Accumulators and output
  // ---------------------------------------------------------------------------
  pmt_sb2_accumulators u_accumulators (
      .clk                (clk),
      .reset              (reset),
      .start              (start),
      .start_buffer       (buffer),
      .start_token        (slot_token[slot]),
      .start_group        (slot_group[slot]),
      .buffer_full        (buffer_full),
      .read_valid         (stage1.valid),
      .read_buffer        (stage1.buffer),
      .read_trial         (stage1.trial),
      .read_first         (stage1.first),
      .add_valid          (stage2.valid),
      .add_buffer         (stage2.buffer),
      .add_trial          (stage2.trial),
      .add_first          (stage2.first),
      .add_last           (stage2.last),
      .add_invalid        (stage2.invalid || lane_invalid),
      .lane_value         (lane_value),
      .init_write         (init_write),
      .init_address       (init_address[2:0]),
      .fine               (fine),
      .group_done         (group_done),
      .group_bad          (group_bad),
      .group_token        (group_token),
      .error_token        (error_token),
      .group_index        (group_index),
      .block_finished     (block_finished),
      .finished_bank      (finished_bank),
      .read_corrected     (accumulator_corrected),
      .read_uncorrectable (accumulator_error),
      .scrub_tick         (scrub_tick),
      .scrub_corrected    (scrub_corrected[CACHE_RAMS+2:CACHE_RAMS+1]),
      .scrub_uncorrectable(scrub_uncorrectable[CACHE_RAMS+2:CACHE_RAMS+1])
  );

endmodule
