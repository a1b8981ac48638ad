// =============================================================================
// pmt_tb_latency.sv : trigger latency at the full-load input pace
// =============================================================================

module pmt_tb_latency
  import pmt_pkg::*;
  import pmt_tb_pkg::*;
(
    input logic                              clk,
    input logic                              reset_n,
    input longint unsigned                   frames_done,
    input logic                              arvalid,
    input logic                              arready,
    input logic            [DRAM_ADDR_W-1:0] araddr,
    input logic                              trigger_tvalid,
    input logic                              trigger_tready,
    input logic                              trigger_tlast
);
  // ---------------------------------------------------------------------------
  // Full-chip figures
  // ---------------------------------------------------------------------------
  // The input is paced at one packet every 409.6 cycles, the full chip's
  // 250 M channel-samples/s, so each beam-block loads the units as at full
  // load, but each of the NUM_BEAMS beams receives its spectra 32 / NUM_BEAMS
  // times faster than in the full chip.
  localparam int FULL_BEAMS = 32;
  localparam real CYCLE_NS = 2.5;
  localparam real LIMIT_MS = 20.0;
  localparam int INPUT_RING_BLOCKS_PER_BEAM = 8;
  localparam int COARSE_TRIALS = 128;
  localparam int SLOT_BYTES = 64;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // start_frame: the packet that completes the pulse at the band's low edge.
  // block_frame: the last packet of the block after the peak's block, of the
  // pulse's beam, which must be beam 0.
  longint unsigned start_frame = 0;
  longint unsigned block_frame = 0;
  longint unsigned input_base = 0;
  longint unsigned subband_base = 0;
  longint unsigned ring_blocks = 0;
  bit              enabled;

  initial begin
    enabled = $value$plusargs("latency_start_frame=%d", start_frame) &&
        $value$plusargs("latency_block_frame=%d", block_frame) &&
        $value$plusargs("input_ring_base=%h", input_base) && $value$plusargs(
        "subband_ring_base=%h", subband_base) && $value$plusargs("ring_blocks=%d", ring_blocks);
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  longint unsigned cycle;
  longint unsigned start_cycle;
  longint unsigned block_cycle;
  longint unsigned trigger_cycle;
  bit              have_start;
  bit              have_block;
  bit              have_trigger;

  // Stage starts: the first read of a beam-block after reads of another beam
  longint unsigned stage1_start          [$];
  int unsigned     stage1_beam           [$];
  longint unsigned stage2_start          [$];
  int unsigned     stage2_beam           [$];
  int              last_stage1_beam = -1;
  int              last_stage2_beam = -1;

  longint unsigned input_beam_bytes;
  longint unsigned subband_beam_bytes;

  assign input_beam_bytes   = longint'(INPUT_RING_BLOCKS_PER_BEAM * BLOCK_SPECTRA * NUM_CHANNELS);
  assign subband_beam_bytes = longint'(NUM_SUBBANDS * COARSE_TRIALS * SLOT_BYTES) * ring_blocks;

  // Read address and its beam, per ring
  longint unsigned read_address;
  int              input_beam;
  int              subband_beam;

  always_comb begin
    read_address = longint'(araddr);
    input_beam   = int'((read_address - input_base) / input_beam_bytes);
    subband_beam = int'((read_address - subband_base) / subband_beam_bytes);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (enabled) begin
      if (!have_start && frames_done > start_frame) begin
        have_start  <= 1'b1;
        start_cycle <= cycle;
      end
      if (!have_block && frames_done > block_frame) begin
        have_block  <= 1'b1;
        block_cycle <= cycle;
      end
      if (reset_n && !have_trigger && trigger_tvalid && trigger_tready && trigger_tlast) begin
        have_trigger  <= 1'b1;
        trigger_cycle <= cycle;
      end
      if (reset_n && arvalid && arready) begin
        if (read_address >= input_base && read_address < input_base + NUM_BEAMS * input_beam_bytes) begin
          if (input_beam != last_stage1_beam) begin
            stage1_start.push_back(cycle);
            stage1_beam.push_back(input_beam);
            last_stage1_beam = input_beam;
          end
        end else if (read_address >= subband_base &&
                     read_address < subband_base + NUM_BEAMS * subband_beam_bytes) begin
          if (subband_beam != last_stage2_beam) begin
            stage2_start.push_back(cycle);
            stage2_beam.push_back(subband_beam);
            last_stage2_beam = subband_beam;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Spacing of beam-blocks in one stage
  // ---------------------------------------------------------------------------
  // Mean cycles between the starts of beam 0 and beam NUM_BEAMS - 1 in the
  // first round that starts after the block of the pulse's beam is complete.
  function automatic real spacing(string stage, longint unsigned starts[$], int unsigned beams[$]);
    foreach (starts[index]) begin
      if (starts[index] >= block_cycle && beams[index] == 0) begin
        if (index + NUM_BEAMS - 1 >= starts.size()) break;
        for (int beam = 1; beam < NUM_BEAMS; beam++) begin
          if (beams[index+beam] != beam) begin
            pmt_tb_log::error("latency", $sformatf(
                              "%s: beam %0d started after beam %0d in the measured round",
                              stage,
                              beams[index+beam],
                              beams[index+beam-1]
                              ));
            return 0.0;
          end
        end
        return real'(starts[index+NUM_BEAMS-1] - starts[index]) / real'(NUM_BEAMS - 1);
      end
    end
    pmt_tb_log::error("latency", $sformatf(
                      "%s: no whole round of beam-blocks after the block", stage));
    return 0.0;
  endfunction

  function automatic real milliseconds(real cycles);
    return cycles * CYCLE_NS * 1.0e-6;
  endfunction

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  function void report();
    real fill;
    real process;
    real stage1;
    real stage2;
    real queue;
    real total;

    if (!enabled) begin
      pmt_tb_log::error("latency", "latency plusargs missing");
      return;
    end
    if (!have_start || !have_block || !have_trigger) begin
      pmt_tb_log::error("latency", $sformatf(
                        "measurement incomplete: completing packet %0d, block packet %0d, trigger %0d",
                        have_start,
                        have_block,
                        have_trigger
                        ));
      return;
    end
    if (!(start_cycle < block_cycle && block_cycle < trigger_cycle)) begin
      pmt_tb_log::error("latency", $sformatf(
                        "events out of order: packet %0d, block %0d, trigger %0d",
                        start_cycle,
                        block_cycle,
                        trigger_cycle
                        ));
      return;
    end
    stage1  = spacing("stage 1", stage1_start, stage1_beam);
    stage2  = spacing("stage 2", stage2_start, stage2_beam);

    fill    = real'(FULL_BEAMS / NUM_BEAMS) * real'(block_cycle - start_cycle);
    process = real'(trigger_cycle - block_cycle);
    queue   = real'(FULL_BEAMS - NUM_BEAMS) * (stage1 > stage2 ? stage1 : stage2);
    total   = fill + process + queue;

    $display(
        "LATENCY simulated: completing packet at cycle %0d, block complete at %0d, trigger last beat at %0d",
        start_cycle, block_cycle, trigger_cycle);
    $display(
        "LATENCY beam-block spacing in the measured round: stage 1 %0.0f cycles, stage 2 %0.0f cycles",
        stage1, stage2);
    $display(
        "LATENCY fill %0.3f ms (simulated %0d cycles x %0d, the full chip's per-beam input rate)",
        milliseconds(fill), block_cycle - start_cycle, FULL_BEAMS / NUM_BEAMS);
    $display("LATENCY processing %0.3f ms (simulated, block complete to trigger for %0d beams)",
             milliseconds(process), NUM_BEAMS);
    $display("LATENCY queue %0.3f ms (computed, %0d more beam-blocks at the larger stage spacing)",
             milliseconds(queue), FULL_BEAMS - NUM_BEAMS);
    $display("LATENCY total %0.3f ms, limit %0.1f ms", milliseconds(total), LIMIT_MS);
    if (stage1 <= 0.0 || stage2 <= 0.0) return;
    if (milliseconds(total) > LIMIT_MS) begin
      pmt_tb_log::error("latency", $sformatf(
                        "trigger latency %0.3f ms exceeds %0.1f ms", milliseconds(total), LIMIT_MS
                        ));
    end
  endfunction
endmodule
