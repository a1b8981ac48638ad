// =============================================================================
// mem_read_port_formal.sv : outstanding-read limit of one DRAM read ID
// =============================================================================

module mem_read_port_formal
  import pmt_pkg::*;
  import pmt_mem_pkg::*;
#(
    parameter logic [1:0] ID = AXI_ID_WINDOW
) (
    input logic                             clk,
    input logic                             reset,
    input logic           [           15:0] timeout_cycles,
    input logic                             fatal,
    input logic                             entry_valid,
    input response_kind_t                   entry_kind,
    input logic           [            2:0] entry_beats,
    input logic                             entry_last,
    input beam_t                            entry_beam,
    input block_t                           entry_block,
    input logic           [DRAM_ADDR_W-1:0] entry_address,
    input logic                             ar_take,
    input logic                             r_valid,
    input logic           [DRAM_DATA_W-1:0] r_data,
    input logic           [            1:0] r_resp,
    input logic                             r_last,
    input logic                             r_present,
    input logic                             event_ready,
    input logic                             timer_event_ready
);

  // The solver starts from reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (reset);
  end

  logic                         ar_valid;
  logic                         r_ready;

  // Outputs outside the property are left open
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         entry_ready;
  logic       [DRAM_ADDR_W-1:0] ar_address;
  logic       [            7:0] ar_len;
  logic                         rsp_valid;
  logic                         rsp_last;
  logic                         rsp_invalid;
  logic       [            7:0] rsp_tag;
  logic       [DRAM_DATA_W-1:0] rsp_data;
  logic                         event_valid;
  mem_event_t                   event_data;
  logic                         timer_event_valid;
  mem_event_t                   timer_event_data;
  logic                         fatal_request;
  logic                         quarantined;
  /* verilator lint_on UNUSEDSIGNAL */

  pmt_mem_read_port #(
      .ID(ID)
  ) u_port (
      .clk              (clk),
      .reset            (reset),
      .timeout_cycles   (timeout_cycles),
      .fatal            (fatal),
      .entry_valid      (entry_valid),
      .entry_ready      (entry_ready),
      .entry_kind       (entry_kind),
      .entry_beats      (entry_beats),
      .entry_last       (entry_last),
      .entry_tag        ('0),
      .entry_beam       (entry_beam),
      .entry_block      (entry_block),
      .entry_address    (entry_address),
      .ar_valid         (ar_valid),
      .ar_take          (ar_take),
      .ar_address       (ar_address),
      .ar_len           (ar_len),
      .r_valid          (r_valid),
      .r_ready          (r_ready),
      .r_data           (r_data),
      .r_resp           (r_resp),
      .r_last           (r_last),
      .r_present        (r_present),
      .rsp_valid        (rsp_valid),
      .rsp_last         (rsp_last),
      .rsp_invalid      (rsp_invalid),
      .rsp_tag          (rsp_tag),
      .rsp_data         (rsp_data),
      .event_valid      (event_valid),
      .event_ready      (event_ready),
      .event_data       (event_data),
      .timer_event_valid(timer_event_valid),
      .timer_event_ready(timer_event_ready),
      .timer_event_data (timer_event_data),
      .fatal_request    (fatal_request),
      .quarantined      (quarantined)
  );

  // Bursts issued and not yet answered by their last beat
  logic [OUTSTANDING_W:0] outstanding;
  logic                   issue;
  logic                   complete;

  assign issue    = ar_valid && ar_take;
  assign complete = r_valid && r_ready && r_last && outstanding != '0;

  always_ff @(posedge clk) begin
    if (reset) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + (OUTSTANDING_W + 1)'(issue) - (OUTSTANDING_W + 1)'(complete);
    end
  end

  // The count above is the port's own. Stating it lets abc pdr close the
  // induction at once, where the queues' data bits alone kept it busy for over
  // 40 minutes on some runs.
  count_matches_port :
  assert property (@(posedge clk) disable iff (reset) outstanding == u_port.outstanding);

  outstanding_limit :
  assert property (@(posedge clk) disable iff (reset)
                   outstanding <= (OUTSTANDING_W + 1)'(MAX_OUTSTANDING));

endmodule
