// =============================================================================
// pmt_mem_queue_ecc.sv : SECDED events of the queues in RAM
// =============================================================================

module pmt_mem_queue_ecc
  import pmt_pkg::*;
  import pmt_mem_pkg::*;
#(
    parameter int QUEUES = 5
) (
    input logic clk,
    input logic reset,
    input logic corrected    [QUEUES],
    input logic uncorrectable[QUEUES],

    output logic       event_valid,
    input  logic       event_ready,
    output mem_event_t event_data
);

  localparam int REPORT_W = 4;
  localparam int QUEUE_W = $clog2(QUEUES);

  logic [REPORT_W-1:0] corrected_pending;
  logic [REPORT_W-1:0] error_pending     [QUEUES];
  logic [REPORT_W-1:0] corrected_now;
  logic [  REPORT_W:0] corrected_sum;
  logic                send;
  logic                send_error;
  logic [ QUEUE_W-1:0] send_queue;

  // ---------------------------------------------------------------------------
  // Pending reports
  // ---------------------------------------------------------------------------
  // Counts saturate, which takes far more errors than one queue can hold.
  always_comb begin
    corrected_now = '0;
    for (int queue = 0; queue < QUEUES; queue++) begin
      corrected_now = corrected_now + REPORT_W'(corrected[queue]);
    end
  end

  assign corrected_sum = {1'b0, corrected_pending} + {1'b0, corrected_now};

  // Double-bit errors go first, lowest queue first
  always_comb begin
    send_error = 1'b0;
    send_queue = '0;
    for (int queue = QUEUES - 1; queue >= 0; queue--) begin
      if (error_pending[queue] != '0) begin
        send_error = 1'b1;
        send_queue = QUEUE_W'(unsigned'(queue));
      end
    end
  end

  assign send = (!event_valid || event_ready) && (send_error || corrected_pending != '0);

  always_ff @(posedge clk) begin
    if (reset) begin
      corrected_pending <= '0;
      for (int queue = 0; queue < QUEUES; queue++) begin
        error_pending[queue] <= '0;
      end
    end else begin
      for (int queue = 0; queue < QUEUES; queue++) begin
        if (uncorrectable[queue] && error_pending[queue] != '1) begin
          error_pending[queue] <= error_pending[queue] + 1'b1 -
                                  REPORT_W'(send && send_error && send_queue == QUEUE_W'(queue));
        end else if (send && send_error && send_queue == QUEUE_W'(queue)) begin
          error_pending[queue] <= error_pending[queue] - 1'b1;
        end
      end
      if (corrected_sum[REPORT_W]) begin
        corrected_pending <= '1;
      end else begin
        corrected_pending <= corrected_pending + corrected_now - REPORT_W'(send && !send_error);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      event_valid <= 1'b0;
    end else if (send) begin
      event_valid <= 1'b1;
    end else if (event_ready) begin
      event_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      event_data <= send_error ? make_event(1'b1, 1'b1, MEM_QUEUE_ECC_ERROR, '0, 32'(send_queue)) :
          make_event(1'b1, 1'b0, MEM_QUEUE_ECC_CORRECTED, '0, 32'd0);
    end
  end

endmodule
