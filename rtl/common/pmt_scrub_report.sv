// =============================================================================
// pmt_scrub_report.sv : ECC reports of several RAMs, one per cycle
// =============================================================================

module pmt_scrub_report #(
    parameter int SOURCES   = 4,
    parameter int PENDING_W = 8
) (
    input  logic               clk,
    input  logic               reset,
    input  logic [SOURCES-1:0] corrected_in,
    input  logic [SOURCES-1:0] uncorrectable_in,
    output logic               corrected,
    output logic               uncorrectable
);

  localparam int SUM_W = PENDING_W + 1;

  // ---------------------------------------------------------------------------
  // Reports of one cycle, counted
  // ---------------------------------------------------------------------------
  logic [SUM_W-1:0] corrected_new;
  logic [SUM_W-1:0] uncorrectable_new;

  always_comb begin
    corrected_new     = '0;
    uncorrectable_new = '0;
    for (int i = 0; i < SOURCES; i++) begin
      corrected_new     = corrected_new + SUM_W'(corrected_in[i]);
      uncorrectable_new = uncorrectable_new + SUM_W'(uncorrectable_in[i]);
    end
  end

  // ---------------------------------------------------------------------------
  // Pending reports, passed on one per cycle
  // ---------------------------------------------------------------------------
  // The counts saturate. Several RAMs report in one cycle only when a scrub
  // tick finds errors in each of them, and one report leaves per cycle, so the
  // counts stay small while the scrub interval is at least SOURCES cycles.
  logic [PENDING_W-1:0] corrected_pending;
  logic [PENDING_W-1:0] uncorrectable_pending;
  logic [    SUM_W-1:0] corrected_total;
  logic [    SUM_W-1:0] uncorrectable_total;
  logic [    SUM_W-1:0] corrected_left;
  logic [    SUM_W-1:0] uncorrectable_left;

  assign corrected_total     = SUM_W'(corrected_pending) + corrected_new;
  assign uncorrectable_total = SUM_W'(uncorrectable_pending) + uncorrectable_new;
  assign corrected_left      = (corrected_total == '0) ? '0 : corrected_total - 1'b1;
  assign uncorrectable_left  = (uncorrectable_total == '0) ? '0 : uncorrectable_total - 1'b1;

  always_ff @(posedge clk) begin
    if (reset) begin
      corrected_pending     <= '0;
      uncorrectable_pending <= '0;
      corrected             <= 1'b0;
      uncorrectable         <= 1'b0;
    end else begin
      corrected_pending <= (corrected_left > SUM_W'({PENDING_W{1'b1}})) ? '1 :
          PENDING_W'(corrected_left);
      uncorrectable_pending <= (uncorrectable_left > SUM_W'({PENDING_W{1'b1}})) ? '1 :
          PENDING_W'(uncorrectable_left);
      corrected <= corrected_total != '0;
      uncorrectable <= uncorrectable_total != '0;
    end
  end

endmodule
