// =============================================================================
// pmt_dma.sv : candidate records into the host ring
// =============================================================================

module pmt_dma
  import pmt_pkg::*;
  import pmt_csr_map_pkg::*;
#(
    parameter int RECORD_FIFO_DEPTH = RECORD_CREDITS,
    parameter int MAX_OUTSTANDING   = 8,
    parameter int EVENT_QUEUE_DEPTH = 16,
    parameter int LOG_QUEUE_DEPTH   = 4
) (
    input  logic                                 clk,
    input  logic                                 reset,
    // The coincidence fields of cfg_output belong to pmt_coi
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_output_t                          cfg_output,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [           31:0] ring_consumer,
    output logic               [           31:0] ring_producer,
    output logic                                 interrupt_request,
           pmt_record_if.sink                    record,
    output logic               [HOST_ADDR_W-1:0] m_axi_host_awaddr,
    output logic               [            7:0] m_axi_host_awlen,
    output logic               [            2:0] m_axi_host_awsize,
    output logic               [            1:0] m_axi_host_awburst,
    output logic                                 m_axi_host_awvalid,
    input  logic                                 m_axi_host_awready,
    output logic               [HOST_DATA_W-1:0] m_axi_host_wdata,
    output logic               [           15:0] m_axi_host_wstrb,
    output logic                                 m_axi_host_wlast,
    output logic                                 m_axi_host_wvalid,
    input  logic                                 m_axi_host_wready,
    input  logic               [            1:0] m_axi_host_bresp,
    input  logic                                 m_axi_host_bvalid,
    output logic                                 m_axi_host_bready,
           pmt_count_if.source                   count,
           pmt_log_if.source                     log
);

  // Ports closed by reset follow it one cycle later from this flop, so that
  // no output depends on the reset input through logic
  logic reset_held;

  always_ff @(posedge clk) begin
    reset_held <= reset;
  end

  localparam int OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int RECORD_COUNT_W = $clog2(RECORD_FIFO_DEPTH + 1);
  localparam int EVENT_W = 3 + BEAM_W;
  localparam int PENDING_ENTRY_W = 30 + BEAM_W;

  localparam logic [2:0] EVENT_WRITTEN = PMT_DMA_COUNT_RECORDS_WRITTEN[2:0];
  localparam logic [2:0] EVENT_RING_FULL = PMT_DMA_COUNT_DROP_RING_FULL[2:0];
  localparam logic [2:0] EVENT_FIFO_FULL = PMT_DMA_COUNT_DROP_FIFO_FULL[2:0];
  localparam logic [2:0] EVENT_DISABLED = PMT_DMA_COUNT_DROP_DISABLED[2:0];
  localparam logic [2:0] EVENT_WRITE_ERROR = PMT_DMA_COUNT_WRITE_ERROR[2:0];

  // ---------------------------------------------------------------------------
  // Record FIFO
  // ---------------------------------------------------------------------------
  logic    fifo_in_ready;
  logic    head_valid;
  logic    head_pop;
  record_t head;
  logic    input_drop;
  beam_t   input_beam;

  assign record.ready = !reset_held;
  assign input_drop   = record.valid && !reset_held && !fifo_in_ready;
  assign input_beam   = beam_t'(record.record.beam);

  // Occupancies read only by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [$clog2(RECORD_FIFO_DEPTH+1)-1:0] record_count;
  logic    [$clog2(EVENT_QUEUE_DEPTH+1)-1:0] queue_count     [3];
  logic    [  $clog2(LOG_QUEUE_DEPTH+1)-1:0] log_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // The head record is held in its own register, so the FIFO read mux and the
  // head decision sit in separate cycles. The FIFO holds one record fewer, and
  // together they hold RECORD_FIFO_DEPTH records.
  logic                                      queued_valid;
  logic                                      queued_pop;
  record_t                                   queued;
  logic    [  $clog2(RECORD_FIFO_DEPTH)-1:0] queued_count;

  pmt_sync_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(RECORD_FIFO_DEPTH - 1)
  ) u_records (
      .clk      (clk),
      .reset    (reset),
      .in_valid (record.valid && !reset_held),
      .in_ready (fifo_in_ready),
      .in_data  (record.record),
      .out_valid(queued_valid),
      .out_ready(queued_pop),
      .out_data (queued),
      .count    (queued_count)
  );

  assign queued_pop = queued_valid && (!head_valid || head_pop);

  always_ff @(posedge clk) begin
    if (reset) begin
      head_valid <= 1'b0;
    end else if (queued_pop) begin
      head_valid <= 1'b1;
    end else if (head_pop) begin
      head_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (queued_pop) begin
      head <= queued;
    end
  end

  assign record_count = RECORD_COUNT_W'(queued_count) + RECORD_COUNT_W'(head_valid);

  // A record dropped at the input returns its credit as well, so that a
  // source that sent without credit stays in step with the FIFO
  always_ff @(posedge clk) begin
    if (reset) begin
      record.credit <= '0;
    end else begin
      record.credit <= CREDIT_RETURN_W'(head_pop) + CREDIT_RETURN_W'(input_drop);
    end
  end

  // ---------------------------------------------------------------------------
  // Head decision
  // ---------------------------------------------------------------------------
  logic  [31:0] issue_index;
  logic  [31:0] issue_next;
  logic  [31:0] issue_step;
  logic         issue_wrap;
  logic         ring_on;
  logic         ring_full;
  logic         issue_ready;
  logic         load;
  logic         head_drop;
  logic  [ 2:0] head_drop_event;
  beam_t        head_beam;
  logic         outstanding_ready;
  logic         outstanding_empty;

  assign ring_on = cfg_output.ring_entries != 32'h0;
  assign issue_step = issue_index + 1'b1;
  assign issue_wrap = issue_step == cfg_output.ring_entries;
  assign issue_next = issue_wrap ? 32'h0 : issue_step;

  // Both outcomes of the wrap are compared with the consumer index at once, so
  // the compares with ring_entries and ring_consumer are not in series
  assign ring_full = issue_wrap ? ring_consumer == 32'h0 : issue_step == ring_consumer;

  assign head_beam = beam_t'(head.beam);

  assign head_drop = head_valid && (!ring_on || ring_full);
  assign head_drop_event = ring_on ? EVENT_RING_FULL : EVENT_DISABLED;
  assign load = head_valid && ring_on && !ring_full && issue_ready && outstanding_ready;
  assign head_pop = head_drop || load;

  // ---------------------------------------------------------------------------
  // Drop counts per beam
  // ---------------------------------------------------------------------------
  logic [15:0] drop_count[NUM_BEAMS];

  always_ff @(posedge clk) begin
    for (int beam = 0; beam < NUM_BEAMS; beam++) begin
      if (reset) begin
        drop_count[beam] <= '0;
      end else begin
        logic [17:0] sum;
        sum = (load && head_beam == beam_t'(beam)) ? 18'h0 : 18'(drop_count[beam]);
        sum = sum + 18'(input_drop && input_beam == beam_t'(beam)) +
            18'(head_drop && head_beam == beam_t'(beam));
        drop_count[beam] <= (sum > 18'h0FFFF) ? 16'hFFFF : sum[15:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue register and AXI write channels
  // ---------------------------------------------------------------------------
  record_t        issue_record;
  logic           aw_pending;
  logic    [ 1:0] beats_left;
  logic           aw_handshake;
  logic           w_handshake;
  logic    [63:0] slot_address;

  assign aw_handshake = m_axi_host_awvalid && m_axi_host_awready;
  assign w_handshake = m_axi_host_wvalid && m_axi_host_wready;
  assign issue_ready  = (!aw_pending || aw_handshake) &&
      (beats_left == 2'd0 || (beats_left == 2'd1 && w_handshake));
  assign slot_address = {cfg_output.ring_base[63:5], 5'h0} + {27'h0, issue_index, 5'h0};

  always_ff @(posedge clk) begin
    if (reset) begin
      aw_pending  <= 1'b0;
      beats_left  <= 2'd0;
      issue_index <= '0;
    end else begin
      if (load) begin
        aw_pending  <= 1'b1;
        beats_left  <= 2'd2;
        issue_index <= issue_next;
      end else begin
        if (aw_handshake) begin
          aw_pending <= 1'b0;
        end
        if (w_handshake) begin
          beats_left <= beats_left - 1'b1;
        end
        if (!ring_on && !aw_pending && beats_left == 2'd0 && outstanding_empty) begin
          issue_index <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      issue_record                          <= head;
      issue_record.drop_count               <= drop_count[head_beam];
      issue_record.flags[RECORD_FLAG_DROPS] <= drop_count[head_beam] != 16'h0;
      m_axi_host_awaddr                     <= slot_address;
    end
  end

  assign m_axi_host_awlen   = 8'd1;
  assign m_axi_host_awsize  = 3'd4;
  assign m_axi_host_awburst = 2'b01;
  assign m_axi_host_awvalid = aw_pending;
  assign m_axi_host_wvalid  = beats_left != 2'd0;
  assign m_axi_host_wdata   = (beats_left == 2'd2) ? issue_record[127:0] : issue_record[255:128];
  assign m_axi_host_wstrb   = 16'hFFFF;
  assign m_axi_host_wlast   = beats_left == 2'd1;

  // ---------------------------------------------------------------------------
  // Outstanding writes and responses
  // ---------------------------------------------------------------------------
  logic                        b_handshake;
  logic  [PENDING_ENTRY_W-1:0] completed;
  logic                        outstanding_valid;
  logic  [  OUTSTANDING_W-1:0] outstanding_count;
  logic                        write_error;
  beam_t                       completed_beam;
  logic  [               29:0] completed_index;

  assign m_axi_host_bready = !reset;
  // A response with no write outstanding is ignored; the checker flags it
  assign b_handshake       = m_axi_host_bvalid && m_axi_host_bready && outstanding_valid;
  assign outstanding_empty = outstanding_count == '0;
  assign completed_beam    = completed[PENDING_ENTRY_W-1-:BEAM_W];
  assign completed_index   = completed[29:0];
  assign write_error       = b_handshake && m_axi_host_bresp[1];

  pmt_sync_fifo #(
      .WIDTH(PENDING_ENTRY_W),
      .DEPTH(MAX_OUTSTANDING)
  ) u_outstanding (
      .clk      (clk),
      .reset    (reset),
      .in_valid (load),
      .in_ready (outstanding_ready),
      .in_data  ({head_beam, issue_index[29:0]}),
      .out_valid(outstanding_valid),
      .out_ready(b_handshake),
      .out_data (completed),
      .count    (outstanding_count)
  );

  always_ff @(posedge clk) begin
    if (reset) begin
      ring_producer <= '0;
    end else if (b_handshake) begin
      ring_producer <= (ring_producer + 1'b1 == cfg_output.ring_entries) ? 32'h0 :
          ring_producer + 1'b1;
    end else if (!ring_on && !aw_pending && beats_left == 2'd0 && outstanding_empty) begin
      ring_producer <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt coalescing
  // ---------------------------------------------------------------------------
  logic [15:0] coalesce_count;
  logic [31:0] coalesce_timer;
  logic [15:0] coalesce_limit;
  logic        coalesce_fire;

  assign coalesce_limit = (cfg_output.interrupt_coalesce_count == 16'h0) ? 16'h1 :
      cfg_output.interrupt_coalesce_count;
  assign coalesce_fire = coalesce_count != 16'h0 && (coalesce_count >= coalesce_limit ||
      (cfg_output.interrupt_coalesce_cycles != 32'h0 &&
       coalesce_timer >= cfg_output.interrupt_coalesce_cycles));

  always_ff @(posedge clk) begin
    if (reset) begin
      coalesce_count    <= '0;
      coalesce_timer    <= '0;
      interrupt_request <= 1'b0;
    end else begin
      interrupt_request <= coalesce_fire;
      if (coalesce_fire) begin
        coalesce_count <= 16'(b_handshake);
        coalesce_timer <= '0;
      end else begin
        if (b_handshake && coalesce_count != 16'hFFFF) begin
          coalesce_count <= coalesce_count + 1'b1;
        end
        if (coalesce_count != 16'h0 && coalesce_timer != 32'hFFFF_FFFF) begin
          coalesce_timer <= coalesce_timer + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Count events
  // ---------------------------------------------------------------------------
  // Input drops, head drops and responses each have their own queue, so three
  // events in one cycle wait instead of being lost.
  localparam int QUEUES = 3;

  logic               queue_push    [QUEUES];
  logic [EVENT_W-1:0] queue_in      [QUEUES];
  logic               queue_in_ready[QUEUES];
  logic               queue_valid   [QUEUES];
  logic [EVENT_W-1:0] queue_out     [QUEUES];
  logic [ QUEUES-1:0] queue_request;
  logic [ QUEUES-1:0] queue_grant;
  logic               count_lost;
  logic [        2:0] count_lost_id;

  assign queue_push[0] = input_drop;
  assign queue_in[0]   = {EVENT_FIFO_FULL, input_beam};
  assign queue_push[1] = head_drop;
  assign queue_in[1]   = {head_drop_event, head_beam};
  assign queue_push[2] = b_handshake;
  assign queue_in[2]   = {write_error ? EVENT_WRITE_ERROR : EVENT_WRITTEN, completed_beam};

  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_queue
    pmt_sync_fifo #(
        .WIDTH(EVENT_W),
        .DEPTH(EVENT_QUEUE_DEPTH)
    ) u_queue (
        .clk      (clk),
        .reset    (reset),
        .in_valid (queue_push[queue]),
        .in_ready (queue_in_ready[queue]),
        .in_data  (queue_in[queue]),
        .out_valid(queue_valid[queue]),
        .out_ready(queue_grant[queue]),
        .out_data (queue_out[queue]),
        .count    (queue_count[queue])
    );
    assign queue_request[queue] = queue_valid[queue];
  end

  pmt_rr_arb #(
      .N(QUEUES)
  ) u_count_arb (
      .clk    (clk),
      .reset  (reset),
      .request(queue_request),
      .accept (1'b1),
      .grant  (queue_grant)
  );

  always_comb begin
    count.valid   = 1'b0;
    count.counter = '0;
    count.beam    = '0;
    for (int queue = 0; queue < QUEUES; queue++) begin
      if (queue_grant[queue]) begin
        count.valid   = 1'b1;
        count.counter = COUNTER_ID_W'(queue_out[queue][EVENT_W-1-:3]);
        count.beam    = queue_out[queue][BEAM_W-1:0];
      end
    end
    count_lost    = 1'b0;
    count_lost_id = '0;
    for (int queue = QUEUES - 1; queue >= 0; queue--) begin
      if (queue_push[queue] && !queue_in_ready[queue]) begin
        count_lost    = 1'b1;
        count_lost_id = queue_in[queue][EVENT_W-1-:3];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Log entries
  // ---------------------------------------------------------------------------
  // A lost count waits for a cycle without a write-error entry
  logic             lost_pending;
  logic       [2:0] lost_id;
  logic             log_push;
  logic             log_queue_ready;
  log_event_t       log_in;

  always_comb begin
    log_push = 1'b0;
    log_in   = '{unit: UNIT_DMA, code: 8'h00, beam: 8'h00, info: 32'h0};
    if (write_error) begin
      log_push    = 1'b1;
      log_in.code = PMT_DMA_LOG_WRITE_ERROR[7:0];
      log_in.beam = 8'(completed_beam);
      log_in.info = {m_axi_host_bresp, completed_index};
    end else if (lost_pending) begin
      log_push    = 1'b1;
      log_in.code = PMT_DMA_LOG_COUNT_LOST[7:0];
      log_in.info = 32'(lost_id);
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      lost_pending <= 1'b0;
      lost_id      <= '0;
    end else if (count_lost) begin
      lost_pending <= 1'b1;
      lost_id      <= count_lost_id;
    end else if (!write_error && log_queue_ready) begin
      lost_pending <= 1'b0;
    end
  end

  pmt_sync_fifo #(
      .WIDTH($bits(log_event_t)),
      .DEPTH(LOG_QUEUE_DEPTH)
  ) u_log_queue (
      .clk      (clk),
      .reset    (reset),
      .in_valid (log_push),
      .in_ready (log_queue_ready),
      .in_data  (log_in),
      .out_valid(log.valid),
      .out_ready(log.ready),
      .out_data (log.event_entry),
      .count    (log_queue_count)
  );

endmodule
