// =============================================================================
// pmt_scrub_report.sv : ECC reports of several RAMs, summed per cycle
// =============================================================================

module pmt_scrub_report
  import pmt_pkg::*;
#(
    parameter int SOURCES = 4
) (
    input  logic                       clk,
    input  logic                       reset,
    input  logic         [SOURCES-1:0] corrected_in,
    input  logic         [SOURCES-1:0] uncorrectable_in,
    output scrub_count_t               corrected,
    output scrub_count_t               uncorrectable
);

  always_ff @(posedge clk) begin
    if (reset) begin
      corrected     <= '0;
      uncorrectable <= '0;
    end else begin
      corrected     <= SCRUB_COUNT_W'($countones(corrected_in));
      uncorrectable <= SCRUB_COUNT_W'($countones(uncorrectable_in));
    end
  end

endmodule
