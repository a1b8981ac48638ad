// =============================================================================
// tb_nrm_no_zero_dm.sv : normalization test of the build without zero-DM
// =============================================================================

module tb_nrm_no_zero_dm;
  tb_nrm #(.ENABLE_ZERO_DM(1'b0)) u_test ();
endmodule
