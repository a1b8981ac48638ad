// =============================================================================
// pmt_csr_checker.sv : register port handshakes and commit protocol
// =============================================================================

module pmt_csr_checker (
    input logic        clk,
    input logic        reset,
    input logic        s_axil_awready,
    input logic        s_axil_wready,
    input logic        s_axil_arready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        commit_pending,
    input logic        commit_passed,
    input logic        current_bank
);

  // ---------------------------------------------------------------------------
  // Register port
  // ---------------------------------------------------------------------------
  closed_in_reset :
  assert property (@(posedge clk) reset |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  write_response_held :
  assert property (@(posedge clk) disable iff (reset)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  read_response_held :
  assert property (@(posedge clk) disable iff (reset)
                   s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  no_exokay_write :
  assert property (@(posedge clk) disable iff (reset) s_axil_bvalid |-> s_axil_bresp != 2'b01);

  no_exokay_read :
  assert property (@(posedge clk) disable iff (reset) s_axil_rvalid |-> s_axil_rresp != 2'b01);

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------
  passed_only_when_pending :
  assert property (@(posedge clk) disable iff (reset) commit_passed |-> commit_pending);

  bank_flips_only_on_commit :
  assert property (@(posedge clk) disable iff (reset)
                   !(commit_passed && commit_pending) |=> $stable(
      current_bank
  ));

endmodule
