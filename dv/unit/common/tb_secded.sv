// =============================================================================
// tb_secded.sv : SECDED encoder and decoder on every error position
// =============================================================================

module tb_secded;

  localparam int DATA_W = 64;
  localparam int CODE_W = pmt_secded_pkg::code_width(DATA_W);

  logic [DATA_W-1:0] data;
  logic [CODE_W-1:0] codeword;
  logic [CODE_W-1:0] received;
  logic [DATA_W-1:0] decoded;
  logic              corrected;
  logic              uncorrectable;
  int                errors;

  pmt_secded_enc #(
      .DATA_W(DATA_W)
  ) u_encoder (
      .data    (data),
      .codeword(codeword)
  );

  pmt_secded_dec #(
      .DATA_W(DATA_W)
  ) u_decoder (
      .codeword     (received),
      .data         (decoded),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  task automatic check(input string what, input logic expect_corrected,
                       input logic expect_uncorrectable, input logic expect_data);
    #1;
    if (corrected !== expect_corrected || uncorrectable !== expect_uncorrectable ||
        (expect_data && decoded !== data)) begin
      $display("mismatch %s: data %h decoded %h corrected %b uncorrectable %b", what, data,
               decoded, corrected, uncorrectable);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    if (CODE_W != 72) begin
      $display("TEST FAILED: code width %0d, expected 72", CODE_W);
      $fatal(1);
    end
    for (int trial = 0; trial < 200; trial++) begin
      data = {$urandom(), $urandom()};
      #1;
      received = codeword;
      check("clean", 1'b0, 1'b0, 1'b1);
      for (int i = 0; i < CODE_W; i++) begin
        received = codeword ^ (CODE_W'(1) << i);
        check($sformatf("single %0d", i), 1'b1, 1'b0, 1'b1);
      end
      for (int k = 0; k < 20; k++) begin
        int first;
        int second;
        first  = $urandom_range(CODE_W - 1);
        second = (first + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
        received = codeword ^ (CODE_W'(1) << first) ^ (CODE_W'(1) << second);
        check($sformatf("double %0d %0d", first, second), 1'b0, 1'b1, 1'b0);
      end
    end
    if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
