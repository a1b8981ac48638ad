// =============================================================================
// tb_secded.sv : SECDED encoder and decoder on every error position
// =============================================================================

module tb_secded;

  localparam int WIDTHS[4] = '{8, 19, 64, 256};

  int errors = 0;

  for (genvar w = 0; w < 4; w++) begin : g_width
    localparam int DATA_W = WIDTHS[w];
    localparam int CODE_W = pmt_secded_pkg::code_width(DATA_W);

    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] codeword;
    logic [CODE_W-1:0] received;
    logic [DATA_W-1:0] decoded;
    logic              corrected;
    logic              uncorrectable;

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
        $display("width %0d mismatch %s: data %h decoded %h corrected %b uncorrectable %b", DATA_W,
                 what, data, decoded, corrected, uncorrectable);
        errors++;
      end
    endtask

    initial begin
      #(w * 1000000 + 10);
      for (int trial = 0; trial < 100; trial++) begin
        for (int i = 0; i < DATA_W; i++) begin
          data[i] = 1'($urandom());
        end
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
          first = $urandom_range(CODE_W - 1);
          second = (first + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
          received = codeword ^ (CODE_W'(1) << first) ^ (CODE_W'(1) << second);
          check($sformatf("double %0d %0d", first, second), 1'b0, 1'b1, 1'b0);
        end
      end
    end
  end

  initial begin
    #5000000;
    if (pmt_secded_pkg::code_width(64) != 72 || errors != 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
