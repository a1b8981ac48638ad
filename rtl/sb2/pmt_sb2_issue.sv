// =============================================================================
// pmt_sb2_issue.sv : stage-2 token intake and window requests
// =============================================================================

module pmt_sb2_issue (
    input logic clk,
    input logic reset,
    input logic enable,

    pmt_token_if.sink         token,
    pmt_window_read_if.client window_read,
    pmt_token_if.source       done,

    // Delay table
    input  logic                                 bank_valid         [2],
    output logic                                 table_read,
    output logic                                 table_bank,
    output logic [pmt_sb_pkg::DELAY_ENTRY_W-1:0] table_entry,
    // Reserved bits of the first word are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [                         31:0] table_first,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [                         31:0] table_second,
    input  logic                                 table_uncorrectable,

    // Window cache writes
    output logic                            cache_write,
    output logic                            cache_upper,
    output logic [  pmt_pkg::SUBBAND_W+2:0] cache_address,
    output logic [pmt_pkg::DRAM_DATA_W-1:0] cache_data,

    // Window parameters of every cache slot and subband
    output logic                          params_write,
    output logic [pmt_pkg::SUBBAND_W+1:0] params_address,
    output logic [                  35:0] params_data,

    // Slots towards the summation
    output logic                                              slot_started[3],
    output pmt_pkg::block_token_t                             slot_token  [3],
    output logic                  [     pmt_pkg::GROUP_W-1:0] slot_group  [3],
    output logic                  [pmt_pkg::NUM_SUBBANDS-1:0] slot_arrived[3],
    output logic                  [pmt_pkg::NUM_SUBBANDS-1:0] slot_invalid[3],
    input  logic                                              slot_free,
    input  logic                  [                      1:0] free_slot,

    // Events
    output logic                         accept_valid,
    output logic                         accept_bank,
    output logic                         no_table_pulse,
    output pmt_pkg::beam_t               no_table_beam,
    output logic                  [31:0] no_table_info,
    output logic                         invalid_read_pulse,
    output pmt_pkg::beam_t               invalid_read_beam,
    output logic                         table_error_pulse,
    output pmt_pkg::block_token_t        issue_token
);
  import pmt_pkg::*;
  import pmt_sb_pkg::*;

  // Ports closed by reset follow it one cycle later from this flop, so that
  // no output depends on the reset input through logic
  logic reset_held;

  always_ff @(posedge clk) begin
    reset_held <= reset;
  end

  localparam int REQUESTS_W = $clog2(NUM_GROUPS * NUM_SUBBANDS + 1);

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_READ,
    ISSUE_WAIT,
    ISSUE_REQUEST
  } issue_state_t;

  issue_state_t                   state;
  logic                           request_valid;
  logic                           request_ready;
  beam_t                          request_beam;
  subband_t                       request_subband;
  coarse_trial_t                  request_trial;
  seq_t                           request_first_seq;
  logic          [           2:0] request_beats;
  logic          [           7:0] request_tag;
  logic                           has_token;
  block_token_t                   current;
  logic                           no_table;
  logic          [   GROUP_W-1:0] group;
  subband_t                       subband;
  logic          [           1:0] slot;
  logic          [REQUESTS_W-1:0] requests;
  logic                           next_subband;
  logic                           block_end;
  logic                           block_push;
  logic                           block_room;

  // ---------------------------------------------------------------------------
  // Token intake
  // ---------------------------------------------------------------------------
  assign token.ready = !reset_held && enable && !has_token;
  assign accept_valid = token.valid && token.ready;
  assign accept_bank = token.token.bank;

  assign no_table_pulse = accept_valid && !bank_valid[token.token.bank];
  assign no_table_beam = token.token.beam;
  assign no_table_info = 32'(token.token.block);

  // ---------------------------------------------------------------------------
  // Window geometry
  // ---------------------------------------------------------------------------
  logic [   SEQ_W-1:0] window_start;
  logic [         3:0] window_phase;
  logic [OFFSET_W-1:0] base;

  assign base = table_first[16+:OFFSET_W];
  assign window_start = {current.block, 5'd0} - seq_t'(base) - seq_t'(15);
  assign window_phase = window_start[3:0];

  assign table_read = state == ISSUE_READ && !no_table;
  assign table_bank = current.bank;
  assign table_entry = DELAY_ENTRY_W'({group, subband});

  assign params_write = state == ISSUE_WAIT;
  assign params_address = {slot, subband};
  assign params_data = {window_phase, table_second};

  // ---------------------------------------------------------------------------
  // Request sequencing, one group after another into the free slot
  // ---------------------------------------------------------------------------
  assign next_subband = (state == ISSUE_READ && no_table)
                        || (state == ISSUE_WAIT && table_uncorrectable)
                        || (state == ISSUE_REQUEST && request_ready);
  assign block_end    = next_subband && subband == subband_t'(NUM_SUBBANDS - 1)
                        && group == GROUP_W'(NUM_GROUPS - 1);
  assign block_push = block_end;

  always_ff @(posedge clk) begin
    if (reset) begin
      state             <= ISSUE_IDLE;
      has_token         <= 1'b0;
      current           <= '0;
      no_table          <= 1'b0;
      group             <= '0;
      subband           <= '0;
      slot              <= '0;
      requests          <= '0;
      request_valid     <= 1'b0;
      request_beam      <= '0;
      request_subband   <= '0;
      request_trial     <= '0;
      request_first_seq <= '0;
      request_beats     <= '0;
      request_tag       <= '0;
    end else begin
      if (accept_valid) begin
        has_token <= 1'b1;
        current   <= token.token;
        no_table  <= !bank_valid[token.token.bank];
        group     <= '0;
        requests  <= '0;
      end

      case (state)
        ISSUE_IDLE: begin
          if (has_token && !slot_started[slot] && block_room) begin
            subband <= '0;
            state   <= ISSUE_READ;
          end
        end
        ISSUE_READ: begin
          if (!no_table) begin
            state <= ISSUE_WAIT;
          end
        end
        ISSUE_WAIT: begin
          if (!table_uncorrectable) begin
            state             <= ISSUE_REQUEST;
            request_valid     <= 1'b1;
            request_beam      <= current.beam;
            request_subband   <= subband;
            request_trial     <= table_first[6:0];
            request_first_seq <= {window_start[SEQ_W-1:4], 4'd0};
            request_beats     <= (window_phase <= 4'd1) ? 3'd3 : 3'd4;
            request_tag       <= {1'b0, slot, 5'(subband)};
          end
        end
        default: begin
          if (request_ready) begin
            request_valid <= 1'b0;
            requests      <= requests + 1'b1;
          end
        end
      endcase

      if (next_subband) begin
        if (subband == subband_t'(NUM_SUBBANDS - 1)) begin
          state <= ISSUE_IDLE;
          slot  <= (slot == 2'd2) ? 2'd0 : slot + 1'b1;
          group <= group + 1'b1;
          if (group == GROUP_W'(NUM_GROUPS - 1)) begin
            has_token <= 1'b0;
          end
        end else begin
          subband <= subband + 1'b1;
          state   <= ISSUE_READ;
        end
      end
    end
  end

  // Requests leave through a port register, so that the request fields come
  // from flops and req_ready reaches them through one gate. It needs no spare,
  // because requests are issued at least three cycles apart.
  pmt_port_stage #(
      .WIDTH(BEAM_W + SUBBAND_W + COARSE_TRIAL_W + SEQ_W + 3 + 8),
      .SPARE(1'b0)
  ) u_request_port (
      .clk(clk),
      .reset(reset),
      .in_valid(request_valid),
      .in_ready(request_ready),
      .in_data({
        request_beam, request_subband, request_trial, request_first_seq, request_beats, request_tag
      }),
      .out_valid(window_read.req_valid),
      .out_ready(window_read.req_ready),
      .out_data({
        window_read.req_beam,
        window_read.req_subband,
        window_read.req_trial,
        window_read.req_first_seq,
        window_read.req_beats,
        window_read.req_tag
      })
  );

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  logic           response_first;
  logic     [1:0] response_slot;
  subband_t       response_subband;
  logic     [1:0] response_beat;
  logic           mark_invalid;

  assign response_slot = window_read.rsp_tag[6:5];
  assign response_subband = subband_t'(window_read.rsp_tag[4:0]);
  assign mark_invalid     = (state == ISSUE_READ && no_table) || (state == ISSUE_WAIT && table_uncorrectable);

  always_ff @(posedge clk) begin
    if (reset) begin
      for (int q = 0; q < 3; q++) begin
        slot_started[q] <= 1'b0;
        slot_token[q]   <= '0;
        slot_group[q]   <= '0;
        slot_arrived[q] <= '0;
        slot_invalid[q] <= '0;
      end
    end else begin
      for (int q = 0; q < 3; q++) begin
        if (slot_free && free_slot == 2'(q)) begin
          slot_started[q] <= 1'b0;
          slot_arrived[q] <= '0;
          slot_invalid[q] <= '0;
        end
      end
      if (state == ISSUE_IDLE && has_token && !slot_started[slot] && block_room) begin
        slot_started[slot] <= 1'b1;
        slot_token[slot]   <= current;
        slot_group[slot]   <= group;
      end
      if (mark_invalid) begin
        slot_arrived[slot][subband] <= 1'b1;
        slot_invalid[slot][subband] <= 1'b1;
      end
      if (window_read.rsp_valid && window_read.rsp_invalid) begin
        slot_invalid[response_slot][response_subband] <= 1'b1;
      end
      if (window_read.rsp_valid && window_read.rsp_last) begin
        slot_arrived[response_slot][response_subband] <= 1'b1;
      end
    end
  end

  assign table_error_pulse  = state == ISSUE_WAIT && table_uncorrectable;
  assign issue_token        = current;
  assign invalid_read_pulse = window_read.rsp_valid && window_read.rsp_invalid;
  assign invalid_read_beam  = slot_token[response_slot].beam;

  // ---------------------------------------------------------------------------
  // Responses into the window cache
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      response_beat <= '0;
    end else if (window_read.rsp_valid) begin
      response_beat <= window_read.rsp_last ? 2'd0 : response_beat + 1'b1;
    end
  end

  assign response_first = response_beat == '0;
  assign cache_write    = window_read.rsp_valid;
  assign cache_upper    = response_beat[0];
  assign cache_address  = {response_slot, response_subband, response_beat[1]};
  assign cache_data     = window_read.rsp_data;

  // ---------------------------------------------------------------------------
  // Done tokens once every response of a block has arrived
  // ---------------------------------------------------------------------------
  typedef struct packed {
    block_token_t          token;
    logic [REQUESTS_W-1:0] requests;
  } block_entry_t;

  logic                        head_valid;
  block_entry_t                head;
  block_entry_t                push_entry;
  logic                        head_pop;
  logic         [REQUESTS_W:0] completed;
  logic                        done_room;
  logic         [         1:0] block_count;
  logic                        response_end;

  assign response_end = window_read.rsp_valid && window_read.rsp_last;
  assign push_entry.token = current;
  assign push_entry.requests = requests + REQUESTS_W'(state == ISSUE_REQUEST && request_ready);
  assign head_pop            = head_valid && done_room
                               && completed + (REQUESTS_W + 1)'(response_end) >= (REQUESTS_W + 1)'(head.requests);

  pmt_sync_fifo #(
      .WIDTH($bits(block_entry_t)),
      .DEPTH(2)
  ) u_blocks (
      .clk      (clk),
      .reset    (reset),
      .in_valid (block_push),
      .in_ready (block_room),
      .in_data  (push_entry),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (block_count)
  );

  always_ff @(posedge clk) begin
    if (reset) begin
      completed <= '0;
    end else begin
      completed <= completed + (REQUESTS_W + 1)'(response_end)
                   - (head_pop ? (REQUESTS_W + 1)'(head.requests) : '0);
    end
  end

  pmt_port_stage #(
      .WIDTH($bits(block_token_t))
  ) u_done (
      .clk      (clk),
      .reset    (reset),
      .in_valid (head_pop),
      .in_ready (done_room),
      .in_data  (head.token),
      .out_valid(done.valid),
      .out_ready(done.ready),
      .out_data (done.token)
  );

  logic unused_issue;
  assign unused_issue = response_first ^ (|block_count) ^ window_read.rsp_tag[7];

endmodule
