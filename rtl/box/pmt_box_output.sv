// =============================================================================
// pmt_box_output.sv : trial contexts and the result queue
// =============================================================================

module pmt_box_output
  import pmt_pkg::*;
#(
    parameter  int CONTEXTS     = 4,
    parameter  int OUTPUT_DEPTH = 24,
    localparam int SLOT_W       = $clog2(CONTEXTS),
    localparam int TAG_W        = SLOT_W + 1
) (
    input logic clk,
    input logic reset,

    // Context of the sample at the input head
    input  logic                    pop,
    input  beam_t                   head_beam,
    input  block_t                  head_block,
    input  logic                    head_bank,
    input  logic                    head_epoch_start,
    input  fine_trial_t             head_trial,
    output logic                    context_ready,
    output logic        [TAG_W-1:0] head_tag,

    // Best box of a sample
    input  logic                                       result_valid,
    input  logic          [                 TAG_W-1:0] result_tag,
    input  sample_index_t                              result_sample,
    input  logic                                       result_first,
    input  logic                                       result_last,
    input  logic                                       result_snr_valid,
    input  width_index_t                               result_width_index,
    input  snr_t                                       result_snr,
    input  logic          [            FRACTION_W-1:0] result_fraction,
    output beam_t                                      result_beam,
    output fine_trial_t                                result_trial,
    output logic                                       result_bank,
    output logic                                       output_pop,
    output logic          [$clog2(OUTPUT_DEPTH+1)-1:0] queued,

    pmt_box_if.source box,

    // Scrub pacing, ECC reports and the clear after reset
    input  logic         scrub_tick,
    output scrub_count_t ecc_corrected,
    output scrub_count_t ecc_uncorrectable,
    output logic         cleared
);

  localparam int RAM_DEPTH = 32;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int QUEUED_W = $clog2(OUTPUT_DEPTH + 1);

  typedef struct packed {
    beam_t       beam;
    block_t      block;
    logic        bank;
    logic        epoch_start;
    fine_trial_t trial;
  } context_t;

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    sample_index_t sample;
    logic                  first;
    logic                  last;
  } meta_t;

  typedef struct packed {
    logic                  snr_valid;
    width_index_t          width_index;
    snr_t                  snr;
    logic [FRACTION_W-1:0] fraction;
  } outcome_t;

  // ---------------------------------------------------------------------------
  // Trial contexts
  // ---------------------------------------------------------------------------
  // Samples in flight carry only a tag, and the fields fixed for a trial are
  // kept once. A context is reused only after a result of a later one has left.
  context_t             contexts        [CONTEXTS];
  context_t             head_context;
  context_t             output_context;
  logic                 context_valid;
  logic     [TAG_W-1:0] context_next;
  logic     [TAG_W-1:0] context_current;
  logic     [TAG_W-1:0] context_oldest;
  logic     [TAG_W-1:0] context_used;
  logic                 context_new;
  meta_t                output_meta;

  assign head_context = '{
          beam: head_beam,
          block: head_block,
          bank: head_bank,
          epoch_start: head_epoch_start,
          trial: head_trial
      };

  assign context_current = context_next - 1'b1;
  assign context_used = context_next - context_oldest;
  assign context_new = !context_valid || head_context != contexts[context_current[SLOT_W-1:0]];
  assign context_ready = !context_new || int'(context_used) < CONTEXTS;
  assign head_tag = context_new ? context_next : context_current;

  always_ff @(posedge clk) begin
    if (reset) begin
      context_valid  <= 1'b0;
      context_next   <= '0;
      context_oldest <= '0;
    end else begin
      if (pop && context_new) begin
        context_valid <= 1'b1;
        context_next  <= context_next + 1'b1;
      end
      if (output_pop) begin
        context_oldest <= output_meta.tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop && context_new) begin
      contexts[context_next[SLOT_W-1:0]] <= head_context;
    end
  end

  assign result_beam  = contexts[result_tag[SLOT_W-1:0]].beam;
  assign result_trial = contexts[result_tag[SLOT_W-1:0]].trial;
  assign result_bank  = contexts[result_tag[SLOT_W-1:0]].bank;

  // ---------------------------------------------------------------------------
  // Sample fields in flops
  // ---------------------------------------------------------------------------
  // The head entry and its trial context wait in the output register ahead
  // of the port stage. The queue holds one entry fewer, and together they
  // hold OUTPUT_DEPTH entries.
  logic                             queued_valid;
  logic                             queued_pop;
  meta_t                            queued_meta;
  logic  [$clog2(OUTPUT_DEPTH)-1:0] queued_count;
  logic                             meta_valid;

  pmt_sync_fifo #(
      .WIDTH($bits(meta_t)),
      .DEPTH(OUTPUT_DEPTH - 1)
  ) u_meta_queue (
      .clk      (clk),
      .reset    (reset),
      .in_valid (result_valid),
      // Credits keep every sample in flight within the queue
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  ({result_tag, result_sample, result_first, result_last}),
      .out_valid(queued_valid),
      .out_ready(queued_pop),
      .out_data (queued_meta),
      .count    (queued_count)
  );

  // The fields of a result reach the head at least a cycle before its outcome
  // reaches the output register
  assign queued_pop = queued_valid && (!meta_valid || output_pop);

  always_ff @(posedge clk) begin
    if (reset) begin
      meta_valid <= 1'b0;
    end else if (queued_pop) begin
      meta_valid <= 1'b1;
    end else if (output_pop) begin
      meta_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (queued_pop) begin
      output_meta    <= queued_meta;
      output_context <= contexts[queued_meta.tag[SLOT_W-1:0]];
    end
  end

  assign queued = QUEUED_W'(queued_count) + QUEUED_W'(meta_valid);

  // ---------------------------------------------------------------------------
  // Outcomes in an ECC register file
  // ---------------------------------------------------------------------------
  // The clear after reset ends long before the first result, because the
  // history clear that holds the input is far longer.
  logic                      clearing;
  logic     [RAM_ADDR_W-1:0] clear_address;
  logic     [RAM_ADDR_W-1:0] write_pointer;
  logic     [RAM_ADDR_W-1:0] read_pointer;
  logic     [  QUEUED_W-1:0] unread;
  logic                      read_issue;
  outcome_t                  read_outcome;
  logic                      read_corrected;
  logic                      read_uncorrectable;
  logic                      scrub_corrected;
  logic                      scrub_uncorrectable;

  always_ff @(posedge clk) begin
    if (reset) begin
      clearing      <= 1'b1;
      clear_address <= '0;
    end else if (clearing) begin
      clear_address <= clear_address + 1'b1;
      if (clear_address == '1) begin
        clearing <= 1'b0;
      end
    end
  end

  assign cleared = !clearing;

  pmt_ecc_ram #(
      .DATA_W        ($bits(outcome_t)),
      .DEPTH         (RAM_DEPTH),
      .MACRO_MIN_BITS(0)
  ) u_outcome_ram (
      .clk(clk),
      .reset(reset),
      .write_enable(result_valid || clearing),
      .write_address(clearing ? clear_address : write_pointer),
      .write_data        (clearing ? '0 : {
        result_snr_valid, result_width_index, result_snr, result_fraction
      }),
      .read_enable(read_issue),
      .read_address(read_pointer),
      .read_data(read_outcome),
      .read_corrected(read_corrected),
      .read_uncorrectable(read_uncorrectable),
      .scrub_tick(scrub_tick),
      .scrub_corrected(scrub_corrected),
      .scrub_uncorrectable(scrub_uncorrectable)
  );

  // ---------------------------------------------------------------------------
  // Skid and output registers
  // ---------------------------------------------------------------------------
  // A word is taken in the cycle after its read, because a scrub read may
  // replace the RAM output after that. Reads in flight and the two registers
  // never hold more than two words.
  logic           read_fresh;
  logic           skid_valid;
  outcome_t       skid_outcome;
  logic           output_valid;
  outcome_t       output_outcome;
  outcome_t       fresh_outcome;
  logic           output_load;
  logic     [1:0] held;
  logic           port_ready;

  assign output_pop = output_valid && port_ready;
  assign output_load = !output_valid || output_pop;
  assign held = 2'(read_fresh) + 2'(skid_valid) + 2'(output_valid);
  assign read_issue = unread != '0 && (held - 2'(output_pop)) < 2'd2;
  assign fresh_outcome = read_uncorrectable ? '0 : read_outcome;

  always_ff @(posedge clk) begin
    if (reset) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      unread        <= '0;
      read_fresh    <= 1'b0;
      skid_valid    <= 1'b0;
      output_valid  <= 1'b0;
    end else begin
      if (result_valid) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (read_issue) begin
        read_pointer <= read_pointer + 1'b1;
      end
      unread <= unread + QUEUED_W'(result_valid) - QUEUED_W'(read_issue);
      read_fresh <= read_issue;
      if (output_load) begin
        output_valid <= skid_valid || read_fresh;
        skid_valid   <= skid_valid && read_fresh;
      end else begin
        skid_valid <= skid_valid || read_fresh;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (output_load) begin
      output_outcome <= skid_valid ? skid_outcome : fresh_outcome;
    end
    if (read_fresh && (skid_valid || !output_load)) begin
      skid_outcome <= fresh_outcome;
    end
  end

  // ---------------------------------------------------------------------------
  // Box port
  // ---------------------------------------------------------------------------
  typedef struct packed {
    context_t context_fields;
    meta_t    meta;
    outcome_t outcome;
  } port_entry_t;

  port_entry_t port_entry;

  pmt_port_stage #(
      .WIDTH($bits(port_entry_t))
  ) u_port (
      .clk      (clk),
      .reset    (reset),
      .in_valid (output_valid),
      .in_ready (port_ready),
      .in_data  ({output_context, output_meta, output_outcome}),
      .out_valid(box.valid),
      .out_ready(box.ready),
      .out_data (port_entry)
  );

  assign box.beam           = port_entry.context_fields.beam;
  assign box.block          = port_entry.context_fields.block;
  assign box.bank           = port_entry.context_fields.bank;
  assign box.epoch_start    = port_entry.context_fields.epoch_start;
  assign box.trial          = port_entry.context_fields.trial;
  assign box.sample         = port_entry.meta.sample;
  assign box.first          = port_entry.meta.first;
  assign box.last           = port_entry.meta.last;
  assign box.width_index    = port_entry.outcome.width_index;
  assign box.snr            = port_entry.outcome.snr;
  assign box.snr_valid      = port_entry.outcome.snr_valid;
  assign box.valid_fraction = port_entry.outcome.fraction;

  // ---------------------------------------------------------------------------
  // ECC reports
  // ---------------------------------------------------------------------------
  pmt_scrub_report #(
      .SOURCES(2)
  ) u_scrub_report (
      .clk             (clk),
      .reset           (reset),
      .corrected_in    ({read_corrected, scrub_corrected}),
      .uncorrectable_in({read_uncorrectable, scrub_uncorrectable}),
      .corrected       (ecc_corrected),
      .uncorrectable   (ecc_uncorrectable)
  );

endmodule
