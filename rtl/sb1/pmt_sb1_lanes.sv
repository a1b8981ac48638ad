// =============================================================================
// pmt_sb1_lanes.sv : stage-1 tile buffer, work buffers and adder lanes
// =============================================================================

module pmt_sb1_lanes (
    input logic clk,
    input logic reset,

    // Tile buffer writes
    input logic                            tile_write,
    input logic [                     3:0] tile_write_bank,
    input logic [                     6:0] tile_write_address,
    input logic [pmt_pkg::DRAM_DATA_W-1:0] tile_write_data,

    // Rows from the engine
    input pmt_sb_pkg::row_command_t row,

    // Reset sweep
    input logic       init_write,
    input logic [9:0] init_address,

    // Results towards the writer
    output logic                      push_valid,
    output pmt_sb_pkg::writer_entry_t push_entry,

    // Status
    output logic lanes_bad,
    output logic tile_error_pulse,
    output logic work_error_pulse,
    output logic read_corrected,

    input logic scrub_tick,
    output logic [4*pmt_sb_pkg::LANES1-1:0] scrub_corrected,
    output logic [4*pmt_sb_pkg::LANES1-1:0] scrub_uncorrectable
);
  import pmt_pkg::*;
  import pmt_sb_pkg::*;

  localparam int LANES = LANES1;
  localparam int WORK_DEPTH = 2 * LEVEL_ROWS;

  // ---------------------------------------------------------------------------
  // Stage I0: addresses and lane masks
  // ---------------------------------------------------------------------------
  logic [2:0] offset_rows;
  logic [3:0] offset_lanes;
  logic [LANES-1:0] mask_a;
  logic [LANES-1:0] mask_b;
  logic [LANES-1:0] read_a;
  logic [LANES-1:0] read_b;
  logic [6:0] tile_address_a;
  logic [6:0] tile_address_b[LANES];
  logic [9:0] work_address_a;
  logic [9:0] work_address_b[LANES];

  assign offset_rows  = row.offset[6:4];
  assign offset_lanes = row.offset[3:0];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [10:0] time_a;
      logic signed [10:0] time_b;
      logic        [ 4:0] row_of_b;
      time_a   = 11'sd16 - 11'($signed({1'b0, row.row, 4'd0})) + 11'(lane);
      time_b   = time_a - 11'($signed({1'b0, row.offset}));
      row_of_b = 5'(row.row) + 5'(offset_rows) + ((lane < int'(offset_lanes)) ? 5'd1 : 5'd0);
      if (row.leaf) begin
        mask_a[lane] = row.a_ok && time_a >= -11'($signed({1'b0, row.history}));
        mask_b[lane] = row.b_ok && time_b >= -11'($signed({1'b0, row.history}));
      end else begin
        mask_a[lane] = row.a_ok && row.row < row.rows_a;
        mask_b[lane] = row.b_ok && row_of_b < 5'(row.rows_b);
      end
    end
  end

  // Bank m holds lane m of A, and lane (m + dr) mod 16 of B
  always_comb begin
    for (int bank = 0; bank < LANES; bank++) begin
      logic [4:0] row_of_bank;
      logic [3:0] lane_of_bank;
      lane_of_bank = 4'(bank) + offset_lanes;
      row_of_bank = 5'(row.row) + 5'(offset_rows) + ((5'(bank) + 5'(offset_lanes) >= 5'd16) ? 5'd1 : 5'd0);
      read_a[bank] = row.valid && row.read && mask_a[bank];
      read_b[bank] = row.valid && row.read && mask_b[lane_of_bank];
      tile_address_b[bank] = {row.slot, row_of_bank[3:0], row.local_subband};
      work_address_b[bank] = {row.region_in, row.base_b + 9'(row_of_bank)};
    end
  end

  assign tile_address_a = {row.slot, row.row, row.local_subband};
  assign work_address_a = {row.region_in, row.base_a + 9'(row.row)};

  // ---------------------------------------------------------------------------
  // Stages S1 and S2: tile reads, then work reads
  // ---------------------------------------------------------------------------
  // The tile copies take every input from a flop of this module and return
  // their words from flops, two cycles after the read. The work buffers are
  // read one cycle after the tiles, so both words arrive in stage I1.
  row_command_t             row_s1;
  row_command_t             row_s2;
  logic         [LANES-1:0] mask_a_s1;
  logic         [LANES-1:0] mask_b_s1;
  logic         [LANES-1:0] mask_a_s2;
  logic         [LANES-1:0] mask_b_s2;
  logic         [LANES-1:0] tile_read_a;
  logic         [LANES-1:0] tile_read_b;
  logic         [      6:0] tile_read_address_a;
  logic         [      6:0] tile_read_address_b [LANES];
  logic         [      2:0] tile_granule_a;
  logic         [      2:0] tile_granule_b;
  logic         [LANES-1:0] work_read_a_s1;
  logic         [LANES-1:0] work_read_b_s1;
  logic         [      9:0] work_address_a_s1;
  logic         [      9:0] work_address_b_s1   [LANES];
  logic         [LANES-1:0] work_read_a;
  logic         [LANES-1:0] work_read_b;
  logic         [      9:0] work_read_address_a;
  logic         [      9:0] work_read_address_b [LANES];

  always_ff @(posedge clk) begin
    if (reset) begin
      row_s1         <= '0;
      row_s2         <= '0;
      mask_a_s1      <= '0;
      mask_b_s1      <= '0;
      mask_a_s2      <= '0;
      mask_b_s2      <= '0;
      tile_read_a    <= '0;
      tile_read_b    <= '0;
      work_read_a_s1 <= '0;
      work_read_b_s1 <= '0;
      work_read_a    <= '0;
      work_read_b    <= '0;
    end else begin
      row_s1         <= row;
      row_s2         <= row_s1;
      mask_a_s1      <= mask_a;
      mask_b_s1      <= mask_b;
      mask_a_s2      <= mask_a_s1;
      mask_b_s2      <= mask_b_s1;
      tile_read_a    <= read_a & {LANES{row.leaf}};
      tile_read_b    <= read_b & {LANES{row.leaf}};
      work_read_a_s1 <= read_a & {LANES{!row.leaf}};
      work_read_b_s1 <= read_b & {LANES{!row.leaf}};
      work_read_a    <= work_read_a_s1;
      work_read_b    <= work_read_b_s1;
    end
  end

  always_ff @(posedge clk) begin
    tile_read_address_a <= tile_address_a;
    tile_granule_a      <= row.a[4:2];
    tile_granule_b      <= row.b[4:2];
    work_address_a_s1   <= work_address_a;
    work_read_address_a <= work_address_a_s1;
    for (int bank = 0; bank < LANES; bank++) begin
      tile_read_address_b[bank] <= tile_address_b[bank];
      work_address_b_s1[bank]   <= work_address_b[bank];
      work_read_address_b[bank] <= work_address_b_s1[bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Tile write bus, coded once for every bank and copy
  // ---------------------------------------------------------------------------
  localparam int GRANULE_W = 32;
  localparam int GRANULES = DRAM_DATA_W / GRANULE_W;
  localparam int PIECE_W = pmt_secded_pkg::code_width(GRANULE_W);
  localparam int TILE_CODE_W = GRANULES * PIECE_W;
  localparam int COPIES = 2 * LANES;

  localparam int TILE_SELECT_W = $clog2(GRANULES);

  logic [TILE_CODE_W-1:0] tile_code;
  logic [  GRANULE_W-1:0] copy_data          [COPIES];
  logic [     COPIES-1:0] copy_corrected;
  logic [     COPIES-1:0] copy_uncorrectable;
  logic                   bus_next;
  logic                   bus_busy;
  logic [      LANES-1:0] bus_bank;
  logic [            6:0] bus_address;
  logic [TILE_CODE_W-1:0] bus_code;

  for (genvar granule = 0; granule < GRANULES; granule++) begin : g_encode
    pmt_secded_enc #(
        .DATA_W(GRANULE_W)
    ) u_encoder (
        .data    (tile_write_data[granule*GRANULE_W+:GRANULE_W]),
        .codeword(tile_code[granule*PIECE_W+:PIECE_W])
    );
  end

  // ---------------------------------------------------------------------------
  // Tile scrub walker, one granule of every copy per step
  // ---------------------------------------------------------------------------
  // The walker decides one cycle ahead of the copies, on the write bus and
  // the read enables that their input flops take next.
  typedef enum logic [2:0] {
    TILE_SCRUB_IDLE,
    TILE_SCRUB_PENDING,
    TILE_SCRUB_READ,
    TILE_SCRUB_WAIT,
    TILE_SCRUB_CHECK,
    TILE_SCRUB_WRITE
  } tile_scrub_state_t;

  tile_scrub_state_t                     tile_scrub_state;
  logic              [              6:0] tile_scrub_address;
  logic              [TILE_SELECT_W-1:0] tile_scrub_granule;
  logic                                  tile_scrub_retry;
  logic                                  tile_scrub_issue;
  logic                                  tile_scrub_read;
  logic                                  tile_scrub_check;
  logic                                  tile_scrub_report;
  logic                                  tile_bus_seen;
  logic              [       COPIES-1:0] fix_pick;
  logic              [       COPIES-1:0] fix_copy;
  logic              [       COPIES-1:0] fix_enable;
  logic              [    GRANULE_W-1:0] fix_data;
  logic              [    GRANULE_W-1:0] picked_data;
  logic              [      PIECE_W-1:0] fix_code;
  logic                                  fix_issue;
  logic                                  fix_overwritten;

  assign bus_next = tile_write || init_write;
  // The second source reads a rotation of its lane mask, so its OR is taken
  // on the mask, ahead of the bank multiplexers
  assign tile_scrub_issue = tile_scrub_state == TILE_SCRUB_PENDING && !bus_next
                            && !(row.valid && row.read && row.leaf && (|mask_a || |mask_b));
  assign tile_scrub_check = tile_scrub_state == TILE_SCRUB_CHECK;
  assign tile_scrub_report = tile_scrub_check && !tile_scrub_retry;

  // The lowest corrected copy, held in a register for its write-back
  always_comb begin
    logic [COPIES-1:0] below;
    below = copy_corrected << 1;
    for (int step = 1; step < COPIES; step = 2 * step) begin
      below = below | (below << step);
    end
    fix_pick = copy_corrected & ~below;
  end

  // The pick is one-hot, so the copies are ORed rather than chained
  always_comb begin
    picked_data = '0;
    for (int copy = 0; copy < COPIES; copy++) begin
      picked_data = picked_data | ({GRANULE_W{fix_pick[copy]}} & copy_data[copy]);
    end
  end

  // A tile write of the word being fixed wins and ends the write-back
  always_comb begin
    fix_overwritten = init_write;
    for (int copy = 0; copy < COPIES; copy++) begin
      if (fix_copy[copy] && tile_write && tile_write_bank == 4'(copy / 2)
          && tile_write_address == tile_scrub_address) begin
        fix_overwritten = 1'b1;
      end
    end
  end

  assign fix_issue = tile_scrub_state == TILE_SCRUB_WRITE && !bus_next && !fix_overwritten;

  // Every write-back is followed by a second read of the granule without a
  // report, which finds the next corrected copy or ends the step. A bus write
  // that lands between the read and the check may hit the word, so the
  // granule is read again.
  always_ff @(posedge clk) begin
    if (reset) begin
      tile_scrub_state   <= TILE_SCRUB_IDLE;
      tile_scrub_address <= '0;
      tile_scrub_granule <= '0;
      tile_scrub_retry   <= 1'b0;
      tile_bus_seen      <= 1'b0;
      fix_copy           <= '0;
      fix_data           <= '0;
    end else begin
      case (tile_scrub_state)
        TILE_SCRUB_IDLE: begin
          if (scrub_tick) begin
            tile_scrub_state <= TILE_SCRUB_PENDING;
          end
        end
        TILE_SCRUB_PENDING: begin
          if (tile_scrub_issue) begin
            tile_scrub_state <= TILE_SCRUB_READ;
          end
        end
        TILE_SCRUB_READ: begin
          tile_scrub_state <= TILE_SCRUB_WAIT;
        end
        TILE_SCRUB_WAIT: begin
          tile_scrub_state <= TILE_SCRUB_CHECK;
          tile_bus_seen    <= bus_busy;
        end
        TILE_SCRUB_CHECK: begin
          fix_copy <= fix_pick;
          fix_data <= picked_data;
          if (|copy_corrected && (tile_bus_seen || bus_busy || bus_next)) begin
            tile_scrub_state <= TILE_SCRUB_PENDING;
            tile_scrub_retry <= 1'b1;
          end else if (|copy_corrected) begin
            tile_scrub_state <= TILE_SCRUB_WRITE;
          end else begin
            tile_scrub_state <= TILE_SCRUB_IDLE;
            tile_scrub_retry <= 1'b0;
            if (tile_scrub_granule == TILE_SELECT_W'(GRANULES - 1)) begin
              tile_scrub_granule <= '0;
              tile_scrub_address <= tile_scrub_address + 1'b1;
            end else begin
              tile_scrub_granule <= tile_scrub_granule + 1'b1;
            end
          end
        end
        default: begin
          if (fix_issue || fix_overwritten) begin
            tile_scrub_state <= TILE_SCRUB_PENDING;
            tile_scrub_retry <= 1'b1;
          end
        end
      endcase
    end
  end

  pmt_secded_enc #(
      .DATA_W(GRANULE_W)
  ) u_fix_encoder (
      .data    (fix_data),
      .codeword(fix_code)
  );

  // Bus and scrub flops towards the copies
  always_ff @(posedge clk) begin
    if (reset) begin
      bus_busy        <= 1'b0;
      bus_bank        <= '0;
      tile_scrub_read <= 1'b0;
      fix_enable      <= '0;
    end else begin
      bus_busy        <= bus_next;
      tile_scrub_read <= tile_scrub_issue;
      fix_enable      <= {COPIES{fix_issue}} & fix_copy;
      for (int bank = 0; bank < LANES; bank++) begin
        bus_bank[bank] <= (tile_write && tile_write_bank == 4'(bank)) || init_write;
      end
    end
  end

  // The sweep after reset writes code zero, which is the code of data zero
  always_ff @(posedge clk) begin
    bus_address <= init_write ? init_address[6:0] : tile_write_address;
    bus_code    <= init_write ? '0 : (tile_write ? tile_code : {GRANULES{fix_code}});
  end

  // ---------------------------------------------------------------------------
  // Buffers, one bank per lane, one copy per source
  // ---------------------------------------------------------------------------
  logic  [GRANULE_W-1:0] tile_data_a              [LANES];
  logic  [GRANULE_W-1:0] tile_data_b              [LANES];
  part_t [    LANES-1:0] work_data_a;
  part_t [    LANES-1:0] work_data_b;
  logic  [  2*LANES-1:0] work_scrub_corrected;
  logic  [  2*LANES-1:0] work_scrub_uncorrectable;
  logic  [    LANES-1:0] tile_error_a;
  logic  [    LANES-1:0] tile_error_b;
  logic  [    LANES-1:0] work_error_a;
  logic  [    LANES-1:0] work_error_b;
  logic  [    LANES-1:0] corrected_tile_a;
  logic  [    LANES-1:0] corrected_tile_b;
  logic  [    LANES-1:0] corrected_work_a;
  logic  [    LANES-1:0] corrected_work_b;
  logic  [  4*LANES-1:0] report_corrected;
  logic  [  4*LANES-1:0] report_uncorrectable;

  logic                  work_write;
  logic  [          9:0] work_write_address;
  part_t [    LANES-1:0] work_write_data;

  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
    assign copy_data[2*bank]   = tile_data_a[bank];
    assign copy_data[2*bank+1] = tile_data_b[bank];

    pmt_sb1_tile #(
        .GRANULE_W(GRANULE_W),
        .GRANULES (GRANULES),
        .DEPTH    (128)
    ) u_tile_a (
        .clk                  (clk),
        .reset                (reset),
        .write_enable         (bus_bank[bank]),
        .write_address        (bus_address),
        .write_code           (bus_code),
        .read_enable          (tile_read_a[bank]),
        .read_address         (tile_read_address_a),
        .read_granule         (tile_granule_a),
        .read_data            (tile_data_a[bank]),
        .read_corrected       (corrected_tile_a[bank]),
        .read_uncorrectable   (tile_error_a[bank]),
        .scrub_read           (tile_scrub_read),
        .scrub_address        (tile_scrub_address),
        .scrub_granule        (tile_scrub_granule),
        .fix_write            (fix_enable[2*bank]),
        .decoded_corrected    (copy_corrected[2*bank]),
        .decoded_uncorrectable(copy_uncorrectable[2*bank])
    );

    pmt_sb1_tile #(
        .GRANULE_W(GRANULE_W),
        .GRANULES (GRANULES),
        .DEPTH    (128)
    ) u_tile_b (
        .clk                  (clk),
        .reset                (reset),
        .write_enable         (bus_bank[bank]),
        .write_address        (bus_address),
        .write_code           (bus_code),
        .read_enable          (tile_read_b[bank]),
        .read_address         (tile_read_address_b[bank]),
        .read_granule         (tile_granule_b),
        .read_data            (tile_data_b[bank]),
        .read_corrected       (corrected_tile_b[bank]),
        .read_uncorrectable   (tile_error_b[bank]),
        .scrub_read           (tile_scrub_read),
        .scrub_address        (tile_scrub_address),
        .scrub_granule        (tile_scrub_granule),
        .fix_write            (fix_enable[2*bank+1]),
        .decoded_corrected    (copy_corrected[2*bank+1]),
        .decoded_uncorrectable(copy_uncorrectable[2*bank+1])
    );

    assign report_corrected[4*bank]       = tile_scrub_report && copy_corrected[2*bank];
    assign report_corrected[4*bank+1]     = tile_scrub_report && copy_corrected[2*bank+1];
    assign report_uncorrectable[4*bank]   = tile_scrub_report && copy_uncorrectable[2*bank];
    assign report_uncorrectable[4*bank+1] = tile_scrub_report && copy_uncorrectable[2*bank+1];
    assign report_corrected[4*bank+2]     = work_scrub_corrected[2*bank];
    assign report_corrected[4*bank+3]     = work_scrub_corrected[2*bank+1];
    assign report_uncorrectable[4*bank+2] = work_scrub_uncorrectable[2*bank];
    assign report_uncorrectable[4*bank+3] = work_scrub_uncorrectable[2*bank+1];
  end

  pmt_sb1_work #(
      .LANES (LANES),
      .DATA_W(PART_W),
      .DEPTH (WORK_DEPTH)
  ) u_work (
      .clk                (clk),
      .reset              (reset),
      .write_enable       (work_write || init_write),
      .write_address      (init_write ? init_address : work_write_address),
      .write_data         (init_write ? '0 : work_write_data),
      .read_enable_a      (work_read_a),
      .read_address_a     (work_read_address_a),
      .read_data_a        (work_data_a),
      .corrected_a        (corrected_work_a),
      .uncorrectable_a    (work_error_a),
      .read_enable_b      (work_read_b),
      .read_address_b     (work_read_address_b),
      .read_data_b        (work_data_b),
      .corrected_b        (corrected_work_b),
      .uncorrectable_b    (work_error_b),
      .scrub_tick         (scrub_tick),
      .scrub_corrected    (work_scrub_corrected),
      .scrub_uncorrectable(work_scrub_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Stage I1: read data and error flags
  // ---------------------------------------------------------------------------
  row_command_t             row1;
  logic         [LANES-1:0] mask_a1;
  logic         [LANES-1:0] mask_b1;

  always_ff @(posedge clk) begin
    if (reset) begin
      row1    <= '0;
      mask_a1 <= '0;
      mask_b1 <= '0;
    end else begin
      row1    <= row_s2;
      mask_a1 <= mask_a_s2;
      mask_b1 <= mask_b_s2;
    end
  end

  logic tile_error_found;
  logic work_error_found;

  assign tile_error_found = (|tile_error_a) || (|tile_error_b);
  assign work_error_found = (|work_error_a) || (|work_error_b);

  // Reports towards the events, one cycle after the read finds them
  always_ff @(posedge clk) begin
    if (reset) begin
      tile_error_pulse    <= 1'b0;
      work_error_pulse    <= 1'b0;
      read_corrected      <= 1'b0;
      scrub_corrected     <= '0;
      scrub_uncorrectable <= '0;
    end else begin
      tile_error_pulse <= tile_error_found;
      work_error_pulse <= work_error_found;
      read_corrected      <= (|corrected_tile_a) || (|corrected_tile_b)
                             || (|corrected_work_a) || (|corrected_work_b);
      scrub_corrected <= report_corrected;
      scrub_uncorrectable <= report_uncorrectable;
    end
  end

  // Leaf bytes become pairs; the flag code counts as no sample
  function automatic part_t leaf_part(input logic [GRANULE_W-1:0] word, input logic [1:0] channel);
    logic  [7:0] value;
    part_t       part;
    value = word[8*channel+:8];
    if (value == 8'h80) begin
      part = '0;
    end else begin
      part.total = PART_SUM_W'($signed(value));
      part.count = PART_COUNT_W'(1);
    end
    return part;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage I2: per-bank values
  // ---------------------------------------------------------------------------
  row_command_t             row2;
  logic         [LANES-1:0] mask_a2;
  logic         [LANES-1:0] mask_b2;
  part_t                    bank_a2 [LANES];
  part_t                    bank_b2 [LANES];
  logic                     bad;

  always_ff @(posedge clk) begin
    if (reset) begin
      row2    <= '0;
      mask_a2 <= '0;
      mask_b2 <= '0;
      for (int bank = 0; bank < LANES; bank++) begin
        bank_a2[bank] <= '0;
        bank_b2[bank] <= '0;
      end
    end else begin
      row2    <= row1;
      mask_a2 <= mask_a1;
      mask_b2 <= mask_b1;
      for (int bank = 0; bank < LANES; bank++) begin
        if (row1.leaf) begin
          bank_a2[bank] <= leaf_part(tile_data_a[bank], row1.a[1:0]);
          bank_b2[bank] <= leaf_part(tile_data_b[bank], row1.b[1:0]);
        end else begin
          bank_a2[bank] <= work_data_a[bank];
          bank_b2[bank] <= work_data_b[bank];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage I3: rotate the second source into lane order and mask
  // ---------------------------------------------------------------------------
  // Lane l takes bank l - offset, in four shift stages
  part_t rotated_b2[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      rotated_b2[lane] = bank_b2[lane];
    end
    for (int stage = 0; stage < 4; stage++) begin
      part_t shifted[LANES];
      for (int lane = 0; lane < LANES; lane++) begin
        shifted[lane] = rotated_b2[(lane+LANES-(1<<stage))%LANES];
      end
      if (row2.offset[stage]) begin
        rotated_b2 = shifted;
      end
    end
  end

  row_command_t row3;
  part_t        lane_a3[LANES];
  part_t        lane_b3[LANES];

  always_ff @(posedge clk) begin
    if (reset) begin
      row3 <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_a3[lane] <= '0;
        lane_b3[lane] <= '0;
      end
    end else begin
      row3 <= row2;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_a3[lane] <= mask_a2[lane] ? bank_a2[lane] : '0;
        lane_b3[lane] <= mask_b2[lane] ? rotated_b2[lane] : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage I4: add, write back or round for the writer
  // ---------------------------------------------------------------------------
  // The last stage uses only the write fields of the row
  /* verilator lint_off UNUSEDSIGNAL */
  row_command_t row4;
  /* verilator lint_on UNUSEDSIGNAL */
  part_t        lane_total[LANES];
  part_t        lane_sum  [LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_total[lane].total = lane_a3[lane].total + lane_b3[lane].total;
      lane_total[lane].count = lane_a3[lane].count + lane_b3[lane].count;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      row4 <= '0;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_sum[lane] <= '0;
      end
    end else begin
      row4 <= row3;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_sum[lane] <= lane_total[lane];
      end
    end
  end

  assign work_write         = row4.valid && row4.write_work;
  assign work_write_address = {row4.region_out, row4.base_out};
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      work_write_data[lane] = lane_sum[lane];
    end
  end

  // Errors stay with the tile from the row that finds them
  logic bad_next;

  always_comb begin
    bad_next = bad;
    if (row_s2.valid && row_s2.tile_start) begin
      bad_next = row_s2.force_invalid;
    end else if ((row_s2.valid && row_s2.force_invalid) || tile_error_found || work_error_found) begin
      bad_next = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      bad <= 1'b0;
    end else begin
      bad <= bad_next;
    end
  end

  assign lanes_bad = bad;

  // Writer entry, registered beside the sums with the error state they meet
  always_ff @(posedge clk) begin
    if (reset) begin
      push_valid <= 1'b0;
    end else begin
      push_valid <= row3.valid && (row3.output_row || row3.block_end);
    end
  end

  always_ff @(posedge clk) begin
    push_entry.beat      <= row3.output_row;
    push_entry.block_end <= row3.block_end;
    push_entry.token     <= row3.token;
    push_entry.subband   <= row3.subband;
    push_entry.trial     <= row3.trial;
    push_entry.last      <= row3.last;
    for (int lane = 0; lane < LANES; lane++) begin
      if (bad_next || row3.force_invalid) begin
        push_entry.data[16*lane+:16] <= {10'd0, COARSE_INVALID_COUNT};
      end else begin
        push_entry.data[16*lane+:16] <= coarse_of(lane_total[lane]);
      end
    end
  end

endmodule
