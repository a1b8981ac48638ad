// =============================================================================
// pmt_csr_counter_checker.sv : counter ids, reads and clear progress
// =============================================================================

module pmt_csr_counter_checker #(
    parameter int UNIT_PORTS = 10,
    parameter int COUNTER_ID_W = 8,
    parameter int COUNTERS_PER_UNIT = 32
) (
    input logic                    clk,
    input logic                    reset,
    input logic                    count_valid  [UNIT_PORTS],
    input logic [COUNTER_ID_W-1:0] count_counter[UNIT_PORTS],
    input logic                    read_request,
    input logic                    read_done,
    input logic                    read_waiting
);

  for (genvar port = 0; port < UNIT_PORTS; port++) begin : g_port
    counter_id_in_range :
    assert property (@(posedge clk) disable iff (reset)
                     count_valid[port] |-> int'(count_counter[port]) < COUNTERS_PER_UNIT);
  end

  done_only_when_waiting :
  assert property (@(posedge clk) disable iff (reset) read_done |-> read_waiting);

  done_only_for_a_request :
  assert property (@(posedge clk) disable iff (reset) read_done |-> read_request);

endmodule
