// =============================================================================
// pmt_csr_regs.sv : register file and table windows
// =============================================================================

module pmt_csr_regs
  import pmt_pkg::*;
  import pmt_csr_map_pkg::*;
#(
    parameter bit ENABLE_COINCIDENCE = 1'b1,
    parameter bit ENABLE_ZERO_DM = 1'b1,
    localparam int IRQ_BITS = 8,
    localparam int LOG_COUNT_W = 6
) (
    input  logic                               clk,
    input  logic                               reset,
    // Register access
    input  logic                               access_valid,
    input  logic                               access_write,
    input  logic         [     CSR_ADDR_W-1:0] access_address,
    input  logic         [     CSR_DATA_W-1:0] access_data,
    input  logic         [                3:0] access_strobe,
    output logic                               access_done,
    output logic         [     CSR_DATA_W-1:0] access_read_data,
    output logic         [                1:0] access_response,
    // Configuration
    output cfg_network_t                       cfg_network,
    output binding_t                           bindings            [BINDING_ENTRIES],
    output cfg_reorder_t                       cfg_reorder,
    output cfg_search_t                        cfg_search          [              2],
    output cfg_memory_t                        cfg_memory,
    output cfg_output_t                        cfg_output,
    // Commit
    output block_t                             commit_block,
    output logic                               commit_accept,
    output logic                               accept_new_epoch,
    input  logic                               commit_pending,
    input  logic                               commit_new_epoch,
    input  logic                               current_bank,
    input  logic                               bank_locked,
    // Table loading
    output logic                               plan_write_valid,
    output logic         [               15:0] plan_write_address,
    output logic         [               31:0] plan_write_data,
    input  logic                               plan_bank_busy,
    input  logic                               plan_load_error,
    input  logic         [               31:0] plan_cost,
    output logic                               delay_write_valid,
    output logic         [               15:0] delay_write_address,
    output logic         [               31:0] delay_write_data,
    input  logic                               delay_bank_busy,
    input  logic                               delay_load_error,
    input  logic         [               31:0] delay_cost,
    // Status and ring indices
    input  logic                               fatal_error,
    input  logic         [               31:0] ring_producer,
    output logic         [               31:0] ring_consumer,
    // Interrupts, measurement and scrubbing
    output logic         [       IRQ_BITS-1:0] irq_clear,
    output logic         [       IRQ_BITS-1:0] irq_force,
    output logic         [       IRQ_BITS-1:0] irq_enable,
    input  logic         [       IRQ_BITS-1:0] irq_status,
    output logic                               measure_run,
    output logic                               measure_clear,
    input  logic         [               31:0] measure_cycles,
    input  logic         [               31:0] measure_busy,
    output logic         [               31:0] scrub_interval,
    output logic                               write_rejected,
    output logic         [     CSR_ADDR_W-1:0] rejected_address,
    output logic                               commit_rejected,
    // Counters
    output logic                               counter_read_request,
    output logic         [                3:0] counter_read_unit,
    output logic         [LOCAL_COUNTER_W-1:0] counter_read_local,
    output beam_t                              counter_read_beam,
    input  logic                               counter_read_done,
    input  logic         [               31:0] counter_read_value,
    input  logic                               counter_read_error,
    input  logic                               counters_ready,
    input  logic                               rams_cleared,
    output logic                               rams_ready,
    input  logic         [               31:0] counter_lost,
    // Error log
    output logic                               log_pop,
    input  logic                               log_head_valid,
    input  log_event_t                         log_head,
    input  logic         [    LOG_COUNT_W-1:0] log_count,
    output logic                               log_overflow_clear,
    input  logic         [               31:0] log_overflow_count
);

  localparam logic [1:0] RESPONSE_OKAY = 2'b00;
  localparam logic [1:0] RESPONSE_SLVERR = 2'b10;
  localparam logic [1:0] RESPONSE_DECERR = 2'b11;

  localparam logic [31:0] BUILD_VALUE = {
    6'h0, ENABLE_ZERO_DM, ENABLE_COINCIDENCE, 8'(NUM_GROUPS), 8'(NUM_SUBBANDS), 8'(NUM_BEAMS)
  };

  localparam logic [3:0] LAST_UNIT = 4'(unsigned'(COUNTER_UNITS));
  localparam logic [7:0] LAST_BEAM = 8'(unsigned'(NUM_BEAMS - 1));

  // ---------------------------------------------------------------------------
  // Stored registers
  // ---------------------------------------------------------------------------
  logic [31:0] scratch;
  logic [ 7:0] counter_beam;
  logic [ 4:0] counter_local;
  logic [ 3:0] counter_unit;
  logic        counter_auto;
  logic [ 3:0] plan_page;
  logic [ 3:0] delay_page;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic        is_search;
  logic        search_bank;
  logic        is_mask;
  logic        mask_bank;
  logic        is_binding;
  logic        is_plan_window;
  logic        is_delay_window;

  assign is_search = access_address[15:6] == PMT_REG_SEARCH_BANK0[15:6] &&
      access_address[4:2] <= 3'd5;
  assign search_bank = access_address[5];
  assign is_mask = access_address[15:8] == PMT_REG_CHANNEL_MASK0[15:8] &&
      int'(access_address[6:2]) < MASK_WORDS;
  assign mask_bank = access_address[7];
  assign is_binding = access_address[15:8] == PMT_REG_BINDING0[15:8];
  assign is_plan_window = access_address[15:14] == PMT_PLAN_WINDOW[15:14];
  assign is_delay_window = access_address[15:14] == PMT_DELAY_WINDOW[15:14];

  // ---------------------------------------------------------------------------
  // Read view of every register
  // ---------------------------------------------------------------------------
  logic [31:0] view;
  logic        mapped;
  logic [31:0] status_view;
  logic [31:0] search_view;
  logic [31:0] mask_view;
  logic [31:0] binding_view;
  logic [31:0] log_head_view;

  assign status_view = {
    22'h0,
    bank_locked,
    rams_ready,
    delay_load_error,
    plan_load_error,
    delay_bank_busy,
    plan_bank_busy,
    counters_ready,
    current_bank,
    commit_pending,
    fatal_error
  };

  assign log_head_view = log_head_valid ?
      {1'b1, 11'h0, log_head.unit, log_head.code, log_head.beam} : 32'h0;

  always_comb begin
    view   = 32'h0;
    mapped = 1'b1;
    case (access_address)
      PMT_REG_ID: view = PMT_ID_VALUE;
      PMT_REG_VERSION: view = PMT_VERSION_VALUE;
      PMT_REG_BUILD: view = BUILD_VALUE;
      PMT_REG_SCRATCH: view = scratch;
      PMT_REG_STATUS: view = status_view;
      PMT_REG_SCRUB_INTERVAL: view = scrub_interval;
      PMT_REG_IRQ_STATUS: view = 32'(irq_status);
      PMT_REG_IRQ_ENABLE: view = 32'(irq_enable);
      PMT_REG_IRQ_PENDING: view = 32'(irq_status & irq_enable);
      PMT_REG_IRQ_FORCE: view = 32'h0;
      PMT_REG_COMMIT_CONTROL: view = {29'h0, current_bank, commit_new_epoch, commit_pending};
      PMT_REG_COMMIT_BLOCK: view = 32'(commit_block);
      PMT_REG_MEASURE_CONTROL: view = {31'h0, measure_run};
      PMT_REG_MEASURE_CYCLES: view = measure_cycles;
      PMT_REG_MEASURE_BUSY: view = measure_busy;
      PMT_REG_NET_MAC_LOW: view = cfg_network.station_mac[31:0];
      PMT_REG_NET_MAC_HIGH: view = {16'h0, cfg_network.station_mac[47:32]};
      PMT_REG_NET_IP: view = cfg_network.station_ip;
      PMT_REG_NET_UDP_PORT: view = {16'h0, cfg_network.udp_port};
      PMT_REG_NET_PORT_VID: view = {20'h0, cfg_network.port_vid};
      PMT_REG_ROB_MAX_JUMP: view = {16'h0, cfg_reorder.max_jump};
      PMT_REG_ROB_BEAM_TIMEOUT: view = cfg_reorder.beam_timeout;
      PMT_REG_ROB_RESYNC_BEAMS: view = {28'h0, cfg_reorder.resync_beams};
      PMT_REG_MEM_INPUT_BASE_LOW: view = cfg_memory.input_ring_base[31:0];
      PMT_REG_MEM_INPUT_BASE_HIGH: view = {24'h0, cfg_memory.input_ring_base[39:32]};
      PMT_REG_MEM_SUBBAND_BASE_LOW: view = cfg_memory.subband_ring_base[31:0];
      PMT_REG_MEM_SUBBAND_BASE_HIGH: view = {24'h0, cfg_memory.subband_ring_base[39:32]};
      PMT_REG_MEM_RING_BLOCKS: begin
        view = {16'h0, cfg_memory.max_delay_blocks, cfg_memory.subband_ring_blocks};
      end
      PMT_REG_MEM_RESPONSE_TIMEOUT: view = {16'h0, cfg_memory.response_timeout};
      PMT_REG_OUT_VETO_BEAMS: view = {24'h0, cfg_output.veto_beams};
      PMT_REG_OUT_DECIDE_DEADLINE: view = cfg_output.decide_deadline;
      PMT_REG_OUT_TRIGGER_HOLDOFF: view = {16'h0, cfg_output.trigger_holdoff};
      PMT_REG_OUT_COINCIDENCE_BINS:
      view = {20'h0, cfg_output.trial_shift, 6'h0, cfg_output.time_shift};
      PMT_REG_RING_BASE_LOW: view = {cfg_output.ring_base[31:5], 5'h0};
      PMT_REG_RING_BASE_HIGH: view = cfg_output.ring_base[63:32];
      PMT_REG_RING_ENTRIES: view = cfg_output.ring_entries;
      PMT_REG_RING_PRODUCER: view = ring_producer;
      PMT_REG_RING_CONSUMER: view = ring_consumer;
      PMT_REG_RING_COALESCE_COUNT: view = {16'h0, cfg_output.interrupt_coalesce_count};
      PMT_REG_RING_COALESCE_CYCLES: view = cfg_output.interrupt_coalesce_cycles;
      PMT_REG_COUNTER_INDEX: begin
        view = {counter_auto, 11'h0, counter_unit, 3'h0, counter_local, counter_beam};
      end
      PMT_REG_COUNTER_DATA: view = counter_read_value;
      PMT_REG_COUNTER_LOST: view = counter_lost;
      PMT_REG_LOG_STATUS: view = 32'(log_count);
      PMT_REG_LOG_HEAD: view = log_head_view;
      PMT_REG_LOG_INFO: view = log_head_valid ? log_head.info : 32'h0;
      PMT_REG_LOG_POP: view = 32'h0;
      PMT_REG_LOG_OVERFLOW: view = log_overflow_count;
      PMT_REG_PLAN_PAGE: view = {28'h0, plan_page};
      PMT_REG_DELAY_PAGE: view = {28'h0, delay_page};
      PMT_REG_PLAN_COST: view = plan_cost;
      PMT_REG_DELAY_COST: view = delay_cost;
      default: begin
        if (is_search) begin
          view = search_view;
        end else if (is_mask) begin
          view = mask_view;
        end else if (is_binding) begin
          view = binding_view;
        end else if (is_plan_window || is_delay_window) begin
          view = 32'h0;
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Write data with byte strobes
  // ---------------------------------------------------------------------------
  logic [31:0] lane_mask;
  logic [31:0] merged;
  logic [IRQ_BITS-1:0] command;

  assign lane_mask = {
    {8{access_strobe[3]}}, {8{access_strobe[2]}}, {8{access_strobe[1]}}, {8{access_strobe[0]}}
  };
  assign merged = (access_data & lane_mask) | (view & ~lane_mask);
  assign command = access_data[IRQ_BITS-1:0] & lane_mask[IRQ_BITS-1:0];

  // ---------------------------------------------------------------------------
  // Write checks
  // ---------------------------------------------------------------------------
  logic do_write;
  logic banks_busy;
  logic search_reject;
  logic mask_reject;
  logic plan_reject;
  logic delay_reject;
  logic commit_start;
  logic commit_reject;
  logic write_reject;

  assign do_write = access_valid && access_write;
  assign banks_busy = bank_locked || plan_bank_busy || delay_bank_busy;
  assign search_reject = search_bank == current_bank || commit_pending || banks_busy;
  assign mask_reject = mask_bank == current_bank || commit_pending || banks_busy;
  assign plan_reject = access_strobe != 4'hF || commit_pending || bank_locked || plan_bank_busy
                       || !rams_ready;
  assign delay_reject = access_strobe != 4'hF || commit_pending || bank_locked || delay_bank_busy
                        || !rams_ready;
  assign commit_start = do_write && access_address == PMT_REG_COMMIT_CONTROL && command[0];
  assign commit_reject = commit_start && (commit_pending || banks_busy);

  always_comb begin
    write_reject = 1'b0;
    if (do_write && access_address[15:14] == 2'b00) begin
      if (is_search) begin
        write_reject = search_reject;
      end else if (is_mask) begin
        write_reject = mask_reject;
      end
    end else if (do_write && is_plan_window) begin
      write_reject = plan_reject;
    end else if (do_write && is_delay_window) begin
      write_reject = delay_reject;
    end
  end

  // ---------------------------------------------------------------------------
  // Counter data reads
  // ---------------------------------------------------------------------------
  logic counter_data_read;
  logic counter_index_valid;
  logic counter_read_finished;

  assign counter_data_read = access_valid && !access_write && access_address == PMT_REG_COUNTER_DATA;
  assign counter_index_valid = counter_unit >= 4'd1 && counter_unit <= LAST_UNIT &&
      counter_beam <= LAST_BEAM;
  assign counter_read_request = counter_data_read && counter_index_valid && counters_ready;
  assign counter_read_unit = counter_unit;
  assign counter_read_local = counter_local;
  assign counter_read_beam = beam_t'(counter_beam);
  assign counter_read_finished = counter_data_read && (!counter_index_valid || counter_read_done);

  // ---------------------------------------------------------------------------
  // Access completion
  // ---------------------------------------------------------------------------
  always_comb begin
    access_done      = access_valid && (!counter_data_read || counter_read_finished);
    access_read_data = view;
    access_response  = RESPONSE_OKAY;
    if (!mapped) begin
      access_response = RESPONSE_DECERR;
    end else if (access_write && (write_reject || commit_reject)) begin
      access_response = RESPONSE_SLVERR;
    end else if (counter_data_read) begin
      if (!counter_index_valid) begin
        access_read_data = 32'h0;
        access_response  = RESPONSE_SLVERR;
      end else if (counter_read_error) begin
        access_response = RESPONSE_SLVERR;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------
  logic write_ok;

  assign write_ok = do_write && mapped && !write_reject;

  pmt_csr_banks u_banks (
      .clk          (clk),
      .reset        (reset),
      .word_address (access_address[7:2]),
      .write_data   (merged),
      .search_write (write_ok && is_search),
      .mask_write   (write_ok && is_mask),
      .binding_write(write_ok && is_binding),
      .cfg_search   (cfg_search),
      .bindings     (bindings),
      .search_view  (search_view),
      .mask_view    (mask_view),
      .binding_view (binding_view)
  );

  always_ff @(posedge clk) begin
    if (reset) begin
      scratch                              <= '0;
      scrub_interval                       <= RESET_SCRUB_INTERVAL;
      irq_enable                           <= '0;
      measure_run                          <= 1'b1;
      counter_beam                         <= '0;
      counter_local                        <= '0;
      counter_unit                         <= '0;
      counter_auto                         <= 1'b0;
      plan_page                            <= '0;
      delay_page                           <= '0;
      ring_consumer                        <= '0;
      commit_block                         <= '0;

      cfg_network                          <= '0;

      cfg_reorder                          <= '0;
      cfg_reorder.max_jump                 <= RESET_MAX_JUMP;
      cfg_reorder.beam_timeout             <= RESET_BEAM_TIMEOUT;
      cfg_reorder.resync_beams             <= RESET_RESYNC_BEAMS;

      cfg_memory                           <= '0;
      cfg_memory.input_ring_base           <= RESET_INPUT_RING_BASE;
      cfg_memory.subband_ring_base         <= RESET_SUBBAND_RING_BASE;
      cfg_memory.subband_ring_blocks       <= RESET_SUBBAND_RING_BLOCKS;
      cfg_memory.max_delay_blocks          <= RESET_MAX_DELAY_BLOCKS;
      cfg_memory.response_timeout          <= RESET_RESPONSE_TIMEOUT;

      cfg_output                           <= '0;
      cfg_output.veto_beams                <= RESET_VETO_BEAMS;
      cfg_output.decide_deadline           <= RESET_DECIDE_DEADLINE;
      cfg_output.trigger_holdoff           <= RESET_TRIGGER_HOLDOFF;
      cfg_output.time_shift                <= RESET_TIME_SHIFT;
      cfg_output.trial_shift               <= RESET_TRIAL_SHIFT;
      cfg_output.interrupt_coalesce_count  <= RESET_COALESCE_COUNT;
      cfg_output.interrupt_coalesce_cycles <= RESET_COALESCE_CYCLES;
    end else begin
      if (write_ok) begin
        case (access_address)
          PMT_REG_SCRATCH:               scratch <= merged;
          PMT_REG_SCRUB_INTERVAL:        scrub_interval <= merged;
          PMT_REG_IRQ_ENABLE:            irq_enable <= merged[IRQ_BITS-1:0];
          PMT_REG_COMMIT_BLOCK:          commit_block <= merged[BLOCK_W-1:0];
          PMT_REG_MEASURE_CONTROL:       measure_run <= merged[0];
          PMT_REG_NET_MAC_LOW:           cfg_network.station_mac[31:0] <= merged;
          PMT_REG_NET_MAC_HIGH:          cfg_network.station_mac[47:32] <= merged[15:0];
          PMT_REG_NET_IP:                cfg_network.station_ip <= merged;
          PMT_REG_NET_UDP_PORT:          cfg_network.udp_port <= merged[15:0];
          PMT_REG_NET_PORT_VID:          cfg_network.port_vid <= merged[11:0];
          PMT_REG_ROB_MAX_JUMP:          cfg_reorder.max_jump <= merged[15:0];
          PMT_REG_ROB_BEAM_TIMEOUT:      cfg_reorder.beam_timeout <= merged;
          PMT_REG_ROB_RESYNC_BEAMS:      cfg_reorder.resync_beams <= merged[3:0];
          PMT_REG_MEM_INPUT_BASE_LOW:    cfg_memory.input_ring_base[31:0] <= merged;
          PMT_REG_MEM_INPUT_BASE_HIGH:   cfg_memory.input_ring_base[39:32] <= merged[7:0];
          PMT_REG_MEM_SUBBAND_BASE_LOW:  cfg_memory.subband_ring_base[31:0] <= merged;
          PMT_REG_MEM_SUBBAND_BASE_HIGH: cfg_memory.subband_ring_base[39:32] <= merged[7:0];
          PMT_REG_MEM_RING_BLOCKS: begin
            cfg_memory.subband_ring_blocks <= merged[7:0];
            cfg_memory.max_delay_blocks    <= merged[15:8];
          end
          PMT_REG_MEM_RESPONSE_TIMEOUT:  cfg_memory.response_timeout <= merged[15:0];
          PMT_REG_OUT_VETO_BEAMS:        cfg_output.veto_beams <= merged[7:0];
          PMT_REG_OUT_DECIDE_DEADLINE:   cfg_output.decide_deadline <= merged;
          PMT_REG_OUT_TRIGGER_HOLDOFF:   cfg_output.trigger_holdoff <= merged[15:0];
          PMT_REG_OUT_COINCIDENCE_BINS: begin
            cfg_output.time_shift  <= merged[1:0];
            cfg_output.trial_shift <= merged[11:8];
          end
          PMT_REG_RING_BASE_LOW:         cfg_output.ring_base[31:5] <= merged[31:5];
          PMT_REG_RING_BASE_HIGH:        cfg_output.ring_base[63:32] <= merged;
          PMT_REG_RING_ENTRIES:          cfg_output.ring_entries <= merged;
          PMT_REG_RING_CONSUMER:         ring_consumer <= merged;
          PMT_REG_RING_COALESCE_COUNT:   cfg_output.interrupt_coalesce_count <= merged[15:0];
          PMT_REG_RING_COALESCE_CYCLES:  cfg_output.interrupt_coalesce_cycles <= merged;
          PMT_REG_COUNTER_INDEX: begin
            counter_beam  <= merged[7:0];
            counter_local <= merged[12:8];
            counter_unit  <= merged[19:16];
            counter_auto  <= merged[31];
          end
          PMT_REG_PLAN_PAGE:             plan_page <= merged[3:0];
          PMT_REG_DELAY_PAGE:            delay_page <= merged[3:0];
          default:                       ;
        endcase
      end

      // Index advance after each counter read
      if (counter_read_finished && access_done && counter_auto) begin
        if (counter_beam >= LAST_BEAM) begin
          counter_beam <= '0;
          if (counter_local == 5'd31) begin
            counter_local <= '0;
            counter_unit  <= (counter_unit >= LAST_UNIT) ? 4'd1 : counter_unit + 1'b1;
          end else begin
            counter_local <= counter_local + 1'b1;
          end
        end else begin
          counter_beam <= counter_beam + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RAM clears after reset
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      rams_ready <= 1'b0;
    end else if (rams_cleared && counters_ready) begin
      rams_ready <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Table windows
  // ---------------------------------------------------------------------------
  logic [15:0] window_address_plan;
  logic [15:0] window_address_delay;

  assign window_address_plan  = {plan_page, access_address[13:2]};
  assign window_address_delay = {delay_page, access_address[13:2]};

  always_ff @(posedge clk) begin
    if (reset) begin
      plan_write_valid  <= 1'b0;
      delay_write_valid <= 1'b0;
    end else begin
      plan_write_valid  <= write_ok && is_plan_window;
      delay_write_valid <= write_ok && is_delay_window;
    end
  end

  always_ff @(posedge clk) begin
    if (do_write && is_plan_window) begin
      plan_write_address <= window_address_plan;
      plan_write_data    <= access_data;
    end
    if (do_write && is_delay_window) begin
      delay_write_address <= window_address_delay;
      delay_write_data    <= access_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Pulses towards the event logic and the log
  // ---------------------------------------------------------------------------
  assign measure_clear = write_ok && access_address == PMT_REG_MEASURE_CONTROL && command[1];
  assign write_rejected = do_write && write_reject;
  assign rejected_address = access_address;
  assign commit_rejected = commit_reject;
  assign commit_accept = commit_start && !commit_reject;
  assign accept_new_epoch = command[1];
  assign irq_force = (write_ok && access_address == PMT_REG_IRQ_FORCE) ? command : '0;
  assign irq_clear = (write_ok && access_address == PMT_REG_IRQ_STATUS) ? command : '0;
  assign log_pop = write_ok && access_address == PMT_REG_LOG_POP;
  assign log_overflow_clear = write_ok && access_address == PMT_REG_LOG_OVERFLOW;

endmodule
