// =============================================================================
// pmt_sb1_engine.sv : FDMT plan walk and row issue
// =============================================================================

module pmt_sb1_engine (
    input logic clk,
    input logic reset,

    // Loaded tiles
    input  logic                                           slot_loaded [2],
    input  pmt_pkg::block_token_t                          slot_token  [2],
    input  logic                  [pmt_sb_pkg::TILE_W-1:0] slot_tile   [2],
    input  logic                  [                   7:0] slot_history[2],
    input  logic                                           slot_invalid[2],
    input  logic                                           slot_no_plan[2],
    output logic                                           slot_release,
    output logic                                           release_slot,

    // Plan
    input pmt_sb_pkg::subband_header_t subband_header[2][pmt_pkg::NUM_SUBBANDS],
    output logic entry_read,
    output logic entry_bank,
    output logic [pmt_sb_pkg::PLAN_ADDR_W-1:0] entry_address,
    input pmt_sb_pkg::plan_entry_t entry_data,
    input logic entry_uncorrectable,

    // Rows towards the lanes
    output pmt_sb_pkg::row_command_t       row,
    input  logic                     [4:0] writer_count,
    input  logic                           lanes_bad,
    input  logic                           init_write,
    input  logic                     [8:0] init_address,

    // Events
    output logic                                           block_first_row,
    output logic                                           block_last_row,
    output logic                                           tile_done,
    output logic                                           tile_bad,
    output pmt_pkg::block_token_t                          tile_token,
    output logic                  [pmt_sb_pkg::TILE_W-1:0] tile_index,
    output logic                                           table_error_pulse,
    output logic                                           directory_error_pulse,
    output logic                                           directory_corrected,

    input logic scrub_tick,
    output logic [1:0] scrub_corrected,
    output logic [1:0] scrub_uncorrectable
);
  import pmt_pkg::*;
  import pmt_sb_pkg::*;

  // Cycles from the last row of a level until its results can be read
  localparam int DRAIN = 6;
  // Writer entries kept free for rows already in the lanes, which push seven
  // cycles after their issue
  localparam int WRITER_LIMIT = 8;
  localparam int DESCRIPTORS = 4;

  typedef enum logic [2:0] {
    ENGINE_IDLE,
    ENGINE_SUBBAND,
    ENGINE_LEVELS,
    ENGINE_NO_PLAN,
    ENGINE_DRAIN
  } engine_state_t;

  typedef enum logic [1:0] {
    FETCH_READ,
    FETCH_WAIT,
    FETCH_HOLD,
    FETCH_DONE
  } fetch_state_t;

  engine_state_t                state;
  fetch_state_t                 fetch_state;

  logic                         slot;
  logic            [       1:0] local_subband;
  logic            [       2:0] levels;
  logic                         tile_start;
  logic                         first_tile_row;
  logic            [       2:0] drain_count;
  block_token_t                 token;
  logic            [TILE_W-1:0] tile;
  subband_header_t              header;

  logic                         level_finished;
  logic                         subband_finished;

  assign token  = slot_token[slot];
  assign tile   = slot_tile[slot];
  assign header = subband_header[token.bank][{tile, local_subband}];

  // ---------------------------------------------------------------------------
  // Entry prefetch
  // ---------------------------------------------------------------------------
  logic        [PLAN_ADDR_W-1:0] fetch_pointer;
  logic        [            2:0] fetch_level;
  logic        [            8:0] previous_count;
  logic        [            4:0] descriptor_count;
  logic                          decode_valid;
  // Reserved bits of the entry word are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  plan_entry_t                   decode_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [            2:0] decode_level;
  logic                          decode_error;
  logic                          decode_read_a;
  logic                          decode_read_b;
  logic                          push_valid;
  descriptor_t                   push_descriptor;
  logic                          push_ready;
  logic                          fetch_room;

  logic        [           12:0] directory_a;
  logic        [           12:0] directory_b;
  logic                          directory_a_error;
  logic                          directory_b_error;
  logic                          directory_a_corrected;
  logic                          directory_b_corrected;

  assign fetch_room    = 32'(descriptor_count) + 32'(decode_valid) < DESCRIPTORS;
  assign entry_read    = state == ENGINE_LEVELS && fetch_state == FETCH_READ && fetch_room;
  assign entry_bank    = token.bank;
  assign entry_address = fetch_pointer;

  always_ff @(posedge clk) begin
    if (reset) begin
      fetch_state   <= FETCH_DONE;
      fetch_pointer <= '0;
      fetch_level   <= '0;
      decode_valid  <= 1'b0;
      decode_entry  <= '0;
      decode_level  <= '0;
      decode_error  <= 1'b0;
      decode_read_a <= 1'b0;
      decode_read_b <= 1'b0;
    end else begin
      decode_valid <= 1'b0;
      if (state == ENGINE_SUBBAND) begin
        fetch_state   <= FETCH_READ;
        fetch_pointer <= PLAN_ADDR_W'(header.first);
        fetch_level   <= 3'd1;
      end else begin
        case (fetch_state)
          FETCH_READ: begin
            if (entry_read) begin
              fetch_state <= FETCH_WAIT;
              fetch_pointer <= (fetch_pointer == PLAN_ADDR_W'(PLAN_DEPTH - 1)) ?
                               PLAN_ADDR_W'(PLAN_ENTRY_BASE) : fetch_pointer + 1'b1;
            end
          end
          FETCH_WAIT: begin
            decode_valid  <= 1'b1;
            decode_entry  <= entry_data;
            decode_level  <= fetch_level;
            decode_error  <= entry_uncorrectable;
            decode_read_a <= fetch_level != 3'd1 && 9'(entry_data.a) < previous_count;
            decode_read_b <= fetch_level != 3'd1 && 9'(entry_data.b) < previous_count;
            if (!entry_data.level_end) begin
              fetch_state <= FETCH_READ;
            end else if (fetch_level >= levels) begin
              fetch_state <= FETCH_DONE;
            end else begin
              fetch_state <= FETCH_HOLD;
            end
          end
          FETCH_HOLD: begin
            if (level_finished) begin
              fetch_state <= FETCH_READ;
              fetch_level <= fetch_level + 1'b1;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Directory reads of the previous level, one copy per source
  logic        directory_write;
  logic [ 8:0] directory_write_address;
  logic [12:0] directory_write_data;
  logic        region_previous;

  assign region_previous = !fetch_level[0];

  pmt_ecc_ram #(
      .DATA_W(13),
      .DEPTH (512)
  ) u_directory_a (
      .clk(clk),
      .reset(reset),
      .write_enable(directory_write || init_write),
      .write_address(init_write ? init_address : directory_write_address),
      .write_data(init_write ? '0 : directory_write_data),
      .read_enable(fetch_state == FETCH_WAIT && fetch_level != 3'd1 && 9'(entry_data.a) < previous_count),
      .read_address({region_previous, entry_data.a}),
      .read_data(directory_a),
      .read_corrected(directory_a_corrected),
      .read_uncorrectable(directory_a_error),
      .scrub_tick(scrub_tick),
      .scrub_corrected(scrub_corrected[0]),
      .scrub_uncorrectable(scrub_uncorrectable[0])
  );

  pmt_ecc_ram #(
      .DATA_W(13),
      .DEPTH (512)
  ) u_directory_b (
      .clk(clk),
      .reset(reset),
      .write_enable(directory_write || init_write),
      .write_address(init_write ? init_address : directory_write_address),
      .write_data(init_write ? '0 : directory_write_data),
      .read_enable(fetch_state == FETCH_WAIT && fetch_level != 3'd1 && 9'(entry_data.b) < previous_count),
      .read_address({region_previous, entry_data.b}),
      .read_data(directory_b),
      .read_corrected(directory_b_corrected),
      .read_uncorrectable(directory_b_error),
      .scrub_tick(scrub_tick),
      .scrub_corrected(scrub_corrected[1]),
      .scrub_uncorrectable(scrub_uncorrectable[1])
  );

  assign push_valid = decode_valid;
  always_comb begin
    push_descriptor = '0;
    push_descriptor.a = decode_entry.a;
    push_descriptor.b = decode_entry.b;
    push_descriptor.offset = decode_entry.offset;
    push_descriptor.rows = decode_entry.rows;
    push_descriptor.level_end = decode_entry.level_end;
    push_descriptor.level = decode_level;
    push_descriptor.base_a = directory_a[12:4];
    push_descriptor.rows_a = decode_read_a ? directory_a[3:0] : 4'd0;
    push_descriptor.base_b = directory_b[12:4];
    push_descriptor.rows_b = decode_read_b ? directory_b[3:0] : 4'd0;
    push_descriptor.error     = decode_error || (decode_read_a && directory_a_error)
                                || (decode_read_b && directory_b_error);
  end

  assign table_error_pulse = decode_valid && decode_error;
  assign directory_error_pulse = decode_valid && ((decode_read_a && directory_a_error)
                                                  || (decode_read_b && directory_b_error));
  assign directory_corrected = directory_a_corrected || directory_b_corrected;

  // ---------------------------------------------------------------------------
  // Descriptor queue
  // ---------------------------------------------------------------------------
  logic        current_valid;
  descriptor_t current;
  logic        current_pop;

  pmt_sync_fifo #(
      .WIDTH($bits(descriptor_t)),
      .DEPTH(DESCRIPTORS)
  ) u_descriptors (
      .clk      (clk),
      .reset    (reset),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_descriptor),
      .out_valid(current_valid),
      .out_ready(current_pop),
      .out_data (current),
      .count    (descriptor_count[2:0])
  );
  assign descriptor_count[4:3] = '0;

  // ---------------------------------------------------------------------------
  // Row issue
  // ---------------------------------------------------------------------------
  logic       started;
  logic [3:0] row_reg;
  logic [3:0] row_now;
  logic [8:0] entry_index;
  logic [9:0] base_running;
  logic [8:0] entry_base;
  logic [8:0] base_now;
  logic       top;
  logic       leaf;
  logic       credit;
  logic       issue;
  logic       issue_last_row;

  // No-plan rows
  logic [6:0] empty_trial;
  logic       empty_row;
  logic       empty_issue;
  logic       empty_last;

  assign row_now = started ? row_reg : current.rows - 4'd1;
  assign base_now = started ? entry_base : base_running[8:0];
  assign top = current.level == levels;
  assign leaf = current.level == 3'd1;
  assign credit = 32'(writer_count) <= WRITER_LIMIT;
  assign issue = state == ENGINE_LEVELS && current_valid && drain_count == '0 && (!top || credit);
  assign issue_last_row = issue && row_now == 4'd0;
  assign current_pop = issue_last_row;
  assign level_finished = issue_last_row && current.level_end;
  assign subband_finished = level_finished && top;

  assign empty_issue = state == ENGINE_NO_PLAN && credit;
  assign empty_last = empty_issue && empty_row && empty_trial == 7'd127;

  assign directory_write = issue && !started && !top;
  assign directory_write_address = {current.level[0], entry_index[7:0]};
  assign directory_write_data = {base_running[8:0], current.rows};

  always_ff @(posedge clk) begin
    if (reset) begin
      started        <= 1'b0;
      row_reg        <= '0;
      entry_index    <= '0;
      base_running   <= '0;
      entry_base     <= '0;
      previous_count <= '0;
      drain_count    <= '0;
    end else begin
      if (drain_count != '0) begin
        drain_count <= drain_count - 1'b1;
      end
      if (state == ENGINE_SUBBAND) begin
        entry_index    <= '0;
        base_running   <= '0;
        previous_count <= 9'd32;
        started        <= 1'b0;
      end else if (issue) begin
        if (!started) begin
          entry_base   <= base_running[8:0];
          base_running <= base_running + 10'(current.rows);
        end
        if (row_now == 4'd0) begin
          started     <= 1'b0;
          entry_index <= entry_index + 1'b1;
          if (current.level_end) begin
            previous_count <= entry_index + 1'b1;
            entry_index    <= '0;
            base_running   <= '0;
            drain_count    <= 3'(DRAIN);
          end
        end else begin
          started <= 1'b1;
          row_reg <= row_now - 4'd1;
        end
      end
      if (empty_last && local_subband == 2'd3) begin
        drain_count <= 3'(DRAIN);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tile and subband sequencing
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      state          <= ENGINE_IDLE;
      slot           <= 1'b0;
      local_subband  <= '0;
      levels         <= '0;
      tile_start     <= 1'b0;
      first_tile_row <= 1'b0;
      empty_trial    <= '0;
      empty_row      <= 1'b0;
    end else begin
      case (state)
        ENGINE_IDLE: begin
          if (slot_loaded[slot]) begin
            local_subband  <= '0;
            tile_start     <= 1'b1;
            first_tile_row <= tile == '0;
            empty_trial    <= '0;
            empty_row      <= 1'b0;
            state          <= slot_no_plan[slot] ? ENGINE_NO_PLAN : ENGINE_SUBBAND;
          end
        end
        ENGINE_SUBBAND: begin
          // A valid bank has every header checked, so levels is 1 to 5
          levels <= (header.levels == '0) ? 3'd1 : header.levels;
          state  <= ENGINE_LEVELS;
        end
        ENGINE_LEVELS: begin
          if (issue) begin
            tile_start     <= 1'b0;
            first_tile_row <= 1'b0;
          end
          if (subband_finished) begin
            local_subband <= local_subband + 1'b1;
            state         <= (local_subband == 2'd3) ? ENGINE_DRAIN : ENGINE_SUBBAND;
          end
        end
        ENGINE_NO_PLAN: begin
          if (empty_issue) begin
            tile_start     <= 1'b0;
            first_tile_row <= 1'b0;
            empty_row      <= !empty_row;
            if (empty_row) begin
              empty_trial <= empty_trial + 1'b1;
              if (empty_trial == 7'd127) begin
                local_subband <= local_subband + 1'b1;
                if (local_subband == 2'd3) begin
                  state <= ENGINE_DRAIN;
                end
              end
            end
          end
        end
        default: begin
          if (drain_count == '0) begin
            slot  <= !slot;
            state <= ENGINE_IDLE;
          end
        end
      endcase
    end
  end

  assign slot_release    = state == ENGINE_DRAIN && drain_count == '0;
  assign release_slot    = slot;
  assign tile_done       = slot_release;
  assign tile_bad        = lanes_bad && !slot_no_plan[slot];
  assign tile_token      = token;
  assign tile_index      = tile;
  assign block_first_row = (issue || empty_issue) && first_tile_row;
  assign block_last_row  = slot_release && tile == TILE_W'(TILES - 1);

  // ---------------------------------------------------------------------------
  // Row command
  // ---------------------------------------------------------------------------
  logic last_subband;
  assign last_subband = local_subband == 2'd3 && tile == TILE_W'(TILES - 1);

  always_ff @(posedge clk) begin
    if (reset) begin
      row <= '0;
    end else begin
      row               <= '0;
      row.token         <= token;
      row.slot          <= slot;
      row.local_subband <= local_subband;
      row.subband       <= subband_t'({tile, local_subband});
      row.history       <= slot_history[slot];
      row.tile_start    <= tile_start;
      if (issue) begin
        row.valid         <= 1'b1;
        row.leaf          <= leaf;
        row.read          <= 1'b1;
        row.a             <= current.a;
        row.b             <= current.b;
        row.a_ok          <= leaf ? current.a < 8'd32 : 9'(current.a) < previous_count;
        row.b_ok          <= leaf ? current.b < 8'd32 : 9'(current.b) < previous_count;
        row.offset        <= current.offset;
        row.row           <= row_now;
        row.region_in     <= !current.level[0];
        row.region_out    <= current.level[0];
        row.base_a        <= current.base_a;
        row.rows_a        <= current.rows_a;
        row.base_b        <= current.base_b;
        row.rows_b        <= current.rows_b;
        row.base_out      <= base_now + 9'(row_now);
        row.write_work    <= !top;
        row.output_row    <= top && row_now < 4'd2 && entry_index < 9'd128;
        row.last          <= row_now == 4'd0;
        row.force_invalid <= slot_invalid[slot] || current.error;
        row.block_end     <= top && row_now == 4'd0 && current.level_end && last_subband;
        row.trial         <= entry_index[6:0];
      end else if (empty_issue) begin
        row.valid         <= 1'b1;
        row.row           <= {3'd0, !empty_row};
        row.output_row    <= 1'b1;
        row.last          <= empty_row;
        row.force_invalid <= 1'b1;
        row.block_end     <= empty_last && last_subband;
        row.trial         <= empty_trial;
      end
    end
  end

  logic unused_push_ready;
  assign unused_push_ready = push_ready;

endmodule
