// =============================================================================
// pmt_sb2_accumulators.sv : fine-trial accumulator RAMs and sample output
// =============================================================================

module pmt_sb2_accumulators (
    input logic clk,
    input logic reset,

    // Group start
    input  logic                                         start,
    input  logic                                         start_buffer,
    input  pmt_pkg::block_token_t                        start_token,
    input  logic                  [pmt_pkg::GROUP_W-1:0] start_group,
    output logic                                         buffer_full [2],

    // Operation reading its accumulators
    input logic       read_valid,
    input logic       read_buffer,
    input logic [2:0] read_trial,
    input logic       read_first,

    // Operation adding its lane values one cycle later
    input logic                          add_valid,
    input logic                          add_buffer,
    input logic                    [2:0] add_trial,
    input logic                          add_first,
    input logic                          add_last,
    input logic                          add_invalid,
    input pmt_pkg::coarse_sample_t       lane_value [pmt_sb_pkg::LANES2],

    // Reset sweep
    input logic       init_write,
    input logic [2:0] init_address,

    pmt_fine_if.source fine,

    // Events
    output logic                                         group_done,
    output logic                                         group_bad,
    output pmt_pkg::block_token_t                        group_token,
    output pmt_pkg::block_token_t                        error_token,
    output logic                  [pmt_pkg::GROUP_W-1:0] group_index,
    output logic                                         block_finished,
    output logic                                         finished_bank,
    output logic                                         read_corrected,
    output logic                                         read_uncorrectable,

    input  logic       scrub_tick,
    output logic [1:0] scrub_corrected,
    output logic [1:0] scrub_uncorrectable
);
  import pmt_pkg::*;
  import pmt_sb_pkg::*;

  localparam int LANES = LANES2;
  localparam int FINE_W = $bits(fine_part_t);
  localparam int PIECE_W = pmt_secded_pkg::code_width(FINE_W);
  localparam int WORD_W = LANES * PIECE_W;

  // ---------------------------------------------------------------------------
  // Buffer state
  // ---------------------------------------------------------------------------
  logic                       accumulating   [2];
  logic                       buffer_invalid [2];
  block_token_t               buffer_token   [2];
  logic         [GROUP_W-1:0] buffer_group   [2];

  // ---------------------------------------------------------------------------
  // Scrub requests, one step per tick in each buffer
  // ---------------------------------------------------------------------------
  // A buffer is scrubbed only while it neither accumulates nor drains, and
  // only in a cycle without a read, so the step uses the idle adder stage.
  logic                       scrub_pending  [2];
  logic         [        2:0] scrub_address  [2];
  logic         [        1:0] scrub_issue;
  logic                       scrub2_valid;
  logic                       scrub2_buffer;
  logic         [        2:0] scrub2_address;

  always_comb begin
    scrub_issue = '0;
    for (int b = 0; b < 2; b++) begin
      if (scrub_pending[b] && !accumulating[b] && !buffer_full[b] && !read_valid && !scrub2_valid
          && scrub_issue == '0) begin
        scrub_issue[b] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int b = 0; b < 2; b++) begin
        scrub_pending[b] <= 1'b0;
        scrub_address[b] <= '0;
      end
      scrub2_valid   <= 1'b0;
      scrub2_buffer  <= 1'b0;
      scrub2_address <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (scrub_issue[b]) begin
          scrub_pending[b] <= 1'b0;
          scrub_address[b] <= scrub_address[b] + 1'b1;
        end else if (scrub_tick) begin
          scrub_pending[b] <= 1'b1;
        end
      end
      scrub2_valid   <= |scrub_issue;
      scrub2_buffer  <= scrub_issue[1];
      scrub2_address <= scrub_issue[1] ? scrub_address[1] : scrub_address[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Storage, one RAM per buffer, a word holds one trial of all lanes
  // ---------------------------------------------------------------------------
  logic              output_read;
  logic              output_buffer;
  logic [       2:0] output_trial;

  logic              write3_valid;
  logic              write3_buffer;
  logic [       2:0] write3_address;
  logic [WORD_W-1:0] write3_code;
  logic [WORD_W-1:0] ram_read_code  [2];

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    logic       ram_read;
    logic [2:0] ram_read_address;
    logic       ram_write;

    always_comb begin
      ram_read         = 1'b0;
      ram_read_address = '0;
      if (read_valid && !read_first && read_buffer == 1'(b)) begin
        ram_read         = 1'b1;
        ram_read_address = read_trial;
      end else if (output_read && output_buffer == 1'(b)) begin
        ram_read         = 1'b1;
        ram_read_address = output_trial;
      end else if (scrub_issue[b]) begin
        ram_read         = 1'b1;
        ram_read_address = scrub_address[b];
      end
    end

    assign ram_write = init_write || (write3_valid && write3_buffer == 1'(b));

    pmt_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(TRIALS_PER_GROUP)
    ) u_ram (
        .clk          (clk),
        .write_enable (ram_write),
        .write_address(init_write ? init_address : write3_address),
        .write_data   (init_write ? '0 : write3_code),
        .read_enable  (ram_read),
        .read_address (ram_read_address),
        .read_data    (ram_read_code[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Stage A2: decode, add the lane values
  // ---------------------------------------------------------------------------
  logic       [WORD_W-1:0] code2;
  fine_part_t              previous       [LANES];
  logic       [ LANES-1:0] corrected2;
  logic       [ LANES-1:0] uncorrectable2;

  assign code2 = ram_read_code[add_valid?add_buffer : scrub2_buffer];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_decode
    pmt_secded_dec #(
        .DATA_W(FINE_W)
    ) u_decoder (
        .codeword     (code2[lane*PIECE_W+:PIECE_W]),
        .data         (previous[lane]),
        .corrected    (corrected2[lane]),
        .uncorrectable(uncorrectable2[lane])
    );
  end

  fine_part_t sum3          [LANES];
  logic       last3;
  logic       invalid3;
  logic       scrub3_fixed;
  logic       scrub3_double;
  logic       scrub3_buffer;

  always_ff @(posedge clk) begin
    if (reset) begin
      write3_valid   <= 1'b0;
      write3_buffer  <= 1'b0;
      write3_address <= '0;
      last3          <= 1'b0;
      invalid3       <= 1'b0;
      scrub3_fixed   <= 1'b0;
      scrub3_double  <= 1'b0;
      scrub3_buffer  <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        sum3[lane] <= '0;
      end
    end else begin
      // A scrub step writes back only a word that every lane could correct
      write3_valid   <= add_valid || (scrub2_valid && (|corrected2) && !(|uncorrectable2));
      write3_buffer  <= add_valid ? add_buffer : scrub2_buffer;
      write3_address <= add_valid ? add_trial : scrub2_address;
      last3          <= add_valid && add_last;
      invalid3       <= add_valid && (add_invalid || (!add_first && (|uncorrectable2)));
      scrub3_fixed   <= scrub2_valid && (|corrected2);
      scrub3_double  <= scrub2_valid && (|uncorrectable2);
      scrub3_buffer  <= scrub2_buffer;
      for (int lane = 0; lane < LANES; lane++) begin
        fine_part_t base;
        base = (add_valid && add_first) ? '0 : previous[lane];
        if (add_valid) begin
          sum3[lane].total <= base.total + FINE_TOTAL_W'($signed(lane_value[lane][15:6]));
          sum3[lane].count <= base.count + FINE_COUNT_W'(lane_value[lane][5:0]);
        end else begin
          sum3[lane] <= base;
        end
      end
    end
  end

  always_comb begin
    scrub_corrected                    = '0;
    scrub_uncorrectable                = '0;
    scrub_corrected[scrub3_buffer]     = scrub3_fixed;
    scrub_uncorrectable[scrub3_buffer] = scrub3_double;
  end

  // ---------------------------------------------------------------------------
  // Stage A3: encode and write
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < LANES; lane++) begin : g_encode
    pmt_secded_enc #(
        .DATA_W(FINE_W)
    ) u_encoder (
        .data    (sum3[lane]),
        .codeword(write3_code[lane*PIECE_W+:PIECE_W])
    );
  end

  // ---------------------------------------------------------------------------
  // Buffer bookkeeping
  // ---------------------------------------------------------------------------
  logic drained;

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int b = 0; b < 2; b++) begin
        accumulating[b]   <= 1'b0;
        buffer_full[b]    <= 1'b0;
        buffer_invalid[b] <= 1'b0;
        buffer_token[b]   <= '0;
        buffer_group[b]   <= '0;
      end
    end else begin
      if (start) begin
        accumulating[start_buffer]   <= 1'b1;
        buffer_invalid[start_buffer] <= 1'b0;
        buffer_token[start_buffer]   <= start_token;
        buffer_group[start_buffer]   <= start_group;
      end
      if (write3_valid && invalid3) begin
        buffer_invalid[write3_buffer] <= 1'b1;
      end
      if (write3_valid && last3) begin
        accumulating[write3_buffer] <= 1'b0;
        buffer_full[write3_buffer]  <= 1'b1;
      end
      if (drained) begin
        buffer_full[output_buffer] <= 1'b0;
      end
    end
  end

  assign group_done  = write3_valid && last3;
  assign group_bad   = buffer_invalid[write3_buffer] || invalid3;
  assign group_token = buffer_token[write3_buffer];
  assign group_index = buffer_group[write3_buffer];

  // ---------------------------------------------------------------------------
  // Output: trial by trial, sample by sample, one RAM read per sample
  // ---------------------------------------------------------------------------
  // The RAM output is held while the sample waits for the fine port, so the
  // next read of that buffer is issued only as the sample moves on.
  logic       [4:0] output_sample;
  logic             output_issued;
  logic             held_valid;
  logic       [2:0] held_trial;
  logic       [4:0] held_sample;
  logic             held_end;
  logic             held_move;
  logic             fine_valid;
  fine_part_t       held_part;
  logic             held_corrected;
  logic             held_uncorrectable;

  assign held_move   = held_valid && (!fine_valid || fine.ready);
  assign output_read = buffer_full[output_buffer] && !output_issued && (!held_valid || held_move);
  assign drained     = held_move && held_end;

  always_ff @(posedge clk) begin
    if (reset) begin
      output_buffer <= 1'b0;
      output_trial  <= '0;
      output_sample <= '0;
      output_issued <= 1'b0;
      held_valid    <= 1'b0;
      held_trial    <= '0;
      held_sample   <= '0;
      held_end      <= 1'b0;
    end else begin
      if (output_read) begin
        held_valid    <= 1'b1;
        held_trial    <= output_trial;
        held_sample   <= output_sample;
        held_end      <= output_trial == 3'd7 && output_sample == 5'd31;
        output_sample <= output_sample + 1'b1;
        if (output_sample == 5'd31) begin
          output_trial <= output_trial + 1'b1;
        end
        if (output_trial == 3'd7 && output_sample == 5'd31) begin
          output_issued <= 1'b1;
        end
      end else if (held_move) begin
        held_valid <= 1'b0;
      end
      if (drained) begin
        output_issued <= 1'b0;
        output_buffer <= !output_buffer;
      end
    end
  end

  logic [PIECE_W-1:0] output_piece[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_output_piece
    assign output_piece[lane] = ram_read_code[output_buffer][lane*PIECE_W+:PIECE_W];
  end

  pmt_secded_dec #(
      .DATA_W(FINE_W)
  ) u_output_decoder (
      .codeword     (output_piece[held_sample]),
      .data         (held_part),
      .corrected    (held_corrected),
      .uncorrectable(held_uncorrectable)
  );

  block_token_t               output_token;
  logic         [GROUP_W-1:0] output_group;

  assign output_token = buffer_token[output_buffer];
  assign output_group = buffer_group[output_buffer];

  always_ff @(posedge clk) begin
    if (reset) begin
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
      if (held_move) begin
        fine_valid       <= 1'b1;
        fine.beam        <= output_token.beam;
        fine.block       <= output_token.block;
        fine.bank        <= output_token.bank;
        fine.epoch_start <= output_token.epoch_start;
        fine.trial       <= {output_group, held_trial};
        fine.sample      <= held_sample;
        fine.first       <= output_group == '0 && held_trial == '0 && held_sample == '0;
        fine.last        <= output_group == GROUP_W'(NUM_GROUPS - 1) && held_end;
        if (buffer_invalid[output_buffer] || held_uncorrectable) begin
          fine.value <= {1'b1, 26'd0};
        end else begin
          fine.value <= {1'b0, 11'(held_part.count), 15'(held_part.total)};
        end
      end else if (fine.ready) begin
        fine_valid <= 1'b0;
      end
    end
  end

  assign error_token = (held_move && held_uncorrectable) ? output_token : buffer_token[add_buffer];

  assign read_corrected     = (add_valid && !add_first && (|corrected2))
                              || (held_move && held_corrected);
  assign read_uncorrectable = (add_valid && !add_first && (|uncorrectable2))
                              || (held_move && held_uncorrectable);

  assign fine.valid = fine_valid;
  assign block_finished = fine.valid && fine.ready && fine.last;
  assign finished_bank = fine.bank;

endmodule
