// =============================================================================
// pmt_cnd_save.sv : saved cluster tables in SECDED RAM
// =============================================================================

module pmt_cnd_save
  import pmt_pkg::*;
#(
    localparam int INDEX_W = $clog2(OPEN_CLUSTERS)
) (
    input  logic                                clk,
    input  logic                                reset,
    // Save of the loaded table, one slot per cycle
    input  logic                                save_write,
    input  beam_t                               save_beam,
    input  cluster_t                            save_word,
    // Restore of the next table
    input  logic                                restore_read,
    input  beam_t                               restore_beam,
    input  logic                                restore_pending,
    input  logic                                restore_kept,
    input  logic                  [INDEX_W-1:0] slot_index,
    output cluster_t                            load_value,
    output logic                                slot_lost,
    // Clear after reset
    output logic                                clearing,
           pmt_scrub_if.responder               scrub
);

  localparam int TABLE_DEPTH = NUM_BEAMS * OPEN_CLUSTERS;

  cluster_t                             restore_data;
  logic                                 restore_corrected;
  logic                                 restore_uncorrectable;
  logic                                 scrub_corrected;
  logic                                 scrub_uncorrectable;

  // ---------------------------------------------------------------------------
  // Save pipeline
  // ---------------------------------------------------------------------------
  // The saved word is registered ahead of the SECDED encoder to keep the slot
  // select and the encoder in separate cycles. The write lands one cycle after
  // the read of the same address, which returns the old word either way.
  logic                                 save_pending;
  logic     [$bits(beam_t)+INDEX_W-1:0] save_address;
  cluster_t                             save_data;

  always_ff @(posedge clk) begin
    if (reset) begin
      save_pending <= 1'b0;
    end else begin
      save_pending <= save_write;
    end
  end

  always_ff @(posedge clk) begin
    save_address <= {save_beam, slot_index};
    save_data    <= save_word;
  end

  // ---------------------------------------------------------------------------
  // Clear after reset
  // ---------------------------------------------------------------------------
  // No result is taken before the clear ends
  logic [$clog2(TABLE_DEPTH)-1:0] clear_address;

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

  // ---------------------------------------------------------------------------
  // Table RAM
  // ---------------------------------------------------------------------------
  pmt_ecc_ram #(
      .DATA_W($bits(cluster_t)),
      .DEPTH (TABLE_DEPTH)
  ) u_table_ram (
      .clk                (clk),
      .reset              (reset),
      .write_enable       (save_pending || clearing),
      .write_address      (clearing ? clear_address : save_address),
      .write_data         (clearing ? '0 : save_data),
      .read_enable        (restore_read),
      .read_address       ({restore_beam, slot_index}),
      .read_data          (restore_data),
      .read_corrected     (restore_corrected),
      .read_uncorrectable (restore_uncorrectable),
      .scrub_tick         (scrub.tick),
      .scrub_corrected    (scrub_corrected),
      .scrub_uncorrectable(scrub_uncorrectable)
  );

  // Restored slot, or a free slot for a beam never saved or a lost word
  always_comb begin
    load_value = restore_data;
    if (!restore_kept || restore_uncorrectable) begin
      load_value       = '0;
      load_value.state = CLUSTER_FREE;
    end
  end

  assign slot_lost = restore_pending && restore_kept && restore_uncorrectable;

  always_ff @(posedge clk) begin
    if (reset) begin
      scrub.corrected     <= '0;
      scrub.uncorrectable <= '0;
    end else begin
      scrub.corrected <= SCRUB_COUNT_W'(restore_corrected) + SCRUB_COUNT_W'(scrub_corrected);
      scrub.uncorrectable <= SCRUB_COUNT_W'(restore_uncorrectable) +
          SCRUB_COUNT_W'(scrub_uncorrectable);
    end
  end

endmodule
