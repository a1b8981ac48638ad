// =============================================================================
// pmt_async_fifo.sv : dual-clock FIFO with cross-domain reset handshake
// =============================================================================

module pmt_async_fifo #(
    parameter int WIDTH = 72,
    parameter int DEPTH_LOG2 = 5
) (
    // Write domain
    input  logic             wr_clk,
    input  logic             wr_reset,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,
    output logic             wr_in_reset,

    // Read domain
    input  logic             rd_clk,
    input  logic             rd_reset,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data,
    output logic             rd_in_reset
);

  localparam int DEPTH = 1 << DEPTH_LOG2;
  localparam int PTR_W = DEPTH_LOG2 + 1;

  // Gray pointers a whole FIFO apart differ in their two top bits only
  localparam logic [PTR_W-1:0] FULL_DIFFERENCE = PTR_W'(3) << (PTR_W - 2);

  function automatic logic [PTR_W-1:0] to_gray(input logic [PTR_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Reset handshake
  // ---------------------------------------------------------------------------
  // The write side leads a four-phase handshake whenever it is reset or sees
  // the read side hold. A reset returns only the state machine of its own side
  // to the handshake and leaves request and acknowledge alone, because
  // clearing either could withdraw half of a handshake that the other side
  // has already answered, and a later request would then take that stale
  // answer. Any power-up value of the two is a valid phase of the handshake.
  typedef enum logic [1:0] {
    WRITE_RUN,
    WRITE_HANDSHAKE,
    WRITE_RELEASE
  } write_state_t;

  typedef enum logic {
    READ_RUN,
    READ_HOLD
  } read_state_t;

  write_state_t write_state;
  read_state_t read_state;

  logic reset_request;
  logic reset_request_sync;
  logic read_holding;
  logic read_holding_sync;
  logic reset_ack;
  logic reset_ack_sync;
  logic read_release;

  logic [PTR_W-1:0] write_binary;
  logic [PTR_W-1:0] write_gray;
  logic [PTR_W-1:0] write_gray_sync;
  logic [PTR_W-1:0] read_binary;
  logic [PTR_W-1:0] read_gray;
  logic [PTR_W-1:0] read_gray_sync;

  logic write_fire;
  logic write_clear;
  logic read_fire;
  logic full;
  logic empty;

  // ---------------------------------------------------------------------------
  // Write domain
  // ---------------------------------------------------------------------------
  pmt_sync_bit #(
      .WIDTH(2)
  ) u_read_side_sync (
      .clk  (wr_clk),
      .reset(1'b0),
      .d    ({read_holding, reset_ack}),
      .q    ({read_holding_sync, reset_ack_sync})
  );

  pmt_sync_bit #(
      .WIDTH(PTR_W)
  ) u_read_pointer_sync (
      .clk  (wr_clk),
      .reset(1'b0),
      .d    (read_gray),
      .q    (read_gray_sync)
  );

  // Request rises only once the acknowledge of the last one is seen low
  always_ff @(posedge wr_clk) begin
    if (wr_reset) begin
      write_state <= WRITE_HANDSHAKE;
    end else begin
      case (write_state)
        WRITE_RUN: begin
          if (read_holding_sync) begin
            write_state <= WRITE_HANDSHAKE;
          end
        end
        WRITE_HANDSHAKE: begin
          if (!reset_request) begin
            reset_request <= !reset_ack_sync;
          end else if (reset_ack_sync && read_gray_sync == '0 && write_binary == '0) begin
            write_state   <= WRITE_RELEASE;
            reset_request <= 1'b0;
          end
        end
        default: begin
          if (!reset_ack_sync && read_holding_sync) begin
            write_state <= WRITE_HANDSHAKE;
          end else if (!reset_ack_sync) begin
            write_state <= WRITE_RUN;
          end
        end
      endcase
    end
  end

  assign full = (write_gray ^ read_gray_sync) == FULL_DIFFERENCE;
  assign wr_in_reset = wr_reset || write_state != WRITE_RUN || read_holding_sync;
  assign wr_ready = !wr_in_reset && !full;
  assign write_fire = wr_valid && wr_ready;

  // An acknowledge means the read side holds with its pointer at zero until
  // it sees this pointer at zero too, so the pointer may clear on it. The
  // request drops an edge after the clear.
  assign write_clear = write_state == WRITE_HANDSHAKE && reset_ack_sync;

  always_ff @(posedge wr_clk) begin
    if (write_clear) begin
      write_binary <= '0;
      write_gray   <= '0;
    end else if (write_fire) begin
      write_binary <= write_binary + 1'b1;
      write_gray   <= to_gray(write_binary + 1'b1);
    end
  end

  // Storage in flops, written in the write domain only
  logic [WIDTH-1:0] storage[DEPTH];

  always_ff @(posedge wr_clk) begin
    if (write_fire) begin
      storage[write_binary[DEPTH_LOG2-1:0]] <= wr_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Read domain
  // ---------------------------------------------------------------------------
  pmt_sync_bit #(
      .WIDTH(1)
  ) u_request_sync (
      .clk  (rd_clk),
      .reset(1'b0),
      .d    (reset_request),
      .q    (reset_request_sync)
  );

  pmt_sync_bit #(
      .WIDTH(PTR_W)
  ) u_write_pointer_sync (
      .clk  (rd_clk),
      .reset(1'b0),
      .d    (write_gray),
      .q    (write_gray_sync)
  );

  // The read side answers only while holding, and holds until the request has
  // dropped and the cleared write pointer has arrived
  assign read_holding = read_state == READ_HOLD;
  assign read_release = reset_ack && !reset_request_sync && write_gray_sync == '0;

  always_ff @(posedge rd_clk) begin
    if (rd_reset) begin
      read_state <= READ_HOLD;
    end else begin
      case (read_state)
        READ_RUN: begin
          if (reset_request_sync) begin
            read_state <= READ_HOLD;
          end
        end
        default: begin
          if (!reset_ack) begin
            reset_ack <= reset_request_sync;
          end else if (read_release) begin
            read_state <= READ_RUN;
            reset_ack  <= 1'b0;
          end
        end
      endcase
    end
  end

  assign empty = read_gray == write_gray_sync;
  assign rd_valid = !rd_reset && (read_state == READ_RUN) && !reset_request_sync && !empty;
  assign rd_in_reset = rd_reset || (read_state != READ_RUN) || reset_request_sync;
  assign read_fire = rd_valid && rd_ready;
  assign rd_data = storage[read_binary[DEPTH_LOG2-1:0]];

  always_ff @(posedge rd_clk) begin
    if (rd_reset || read_state != READ_RUN || reset_request_sync) begin
      read_binary <= '0;
      read_gray   <= '0;
    end else if (read_fire) begin
      read_binary <= read_binary + 1'b1;
      read_gray   <= to_gray(read_binary + 1'b1);
    end
  end

endmodule
