// =============================================================================
// pmt_coi_block_queue.sv : beam-block descriptor queue in SECDED RAM
// =============================================================================

module pmt_coi_block_queue
  import pmt_pkg::*;
  import pmt_coi_pkg::*;
#(
    parameter  int DEPTH         = GROUP_DEPTH,
    localparam int RAM_DEPTH     = DEPTH - 2,
    localparam int RAM_ADDRESS_W = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1,
    localparam int COUNT_W       = $clog2(DEPTH + 1)
) (
    input  logic                       clk,
    input  logic                       reset,
    input  logic                       clear_valid,
    input  map_address_t               clear_address,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  group_t                     in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output group_t                     out_data,
    output logic                       out_damaged,
    output logic         [COUNT_W-1:0] count,
    input  logic                       scrub_tick,
    output logic                       ecc_corrected,
    output logic                       ecc_uncorrectable
);

  // Block and stamp sit in the RAM. Beam and record count stay in flops, so a
  // double-bit error never loses track of the records in the record queue.
  typedef struct packed {
    block_t             block;
    logic [STAMP_W-1:0] stamp;
  } stored_t;

  typedef struct packed {
    beam_t                      beam;
    logic [GROUP_RECORDS_W-1:0] records;
  } side_t;

  typedef struct packed {
    group_t group;
    logic   damaged;
  } entry_t;

  function automatic logic [RAM_ADDRESS_W-1:0] next_address(
      input logic [RAM_ADDRESS_W-1:0] address);
    return (address == RAM_ADDRESS_W'(RAM_DEPTH - 1)) ? '0 : address + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Head, next and returning word
  // ---------------------------------------------------------------------------
  // The first two entries are held in registers, so the head is a register
  // and the next entry is ready the cycle after a pop. A RAM read is issued
  // whenever one of those two places will be free when its word returns.
  entry_t                      head;
  entry_t                      next;
  logic                        head_valid;
  logic                        next_valid;
  logic                        returning;
  side_t                       returning_side;
  entry_t                      returned;
  logic                        pop;
  logic                        push;
  logic                        head_kept;
  logic    [              1:0] held;
  logic                        push_to_ram;
  logic                        push_to_registers;
  logic                        ram_read;
  logic                        ram_write;
  logic    [RAM_ADDRESS_W-1:0] ram_write_address;
  logic    [RAM_ADDRESS_W-1:0] ram_read_address;
  logic    [      COUNT_W-1:0] ram_count;
  stored_t                     ram_read_data;
  logic                        ram_read_uncorrectable;
  logic                        ram_read_corrected;
  logic                        scrub_corrected;
  logic                        scrub_uncorrectable;
  side_t                       side                   [RAM_DEPTH];

  assign pop               = out_ready && head_valid;
  assign in_ready          = count != COUNT_W'(DEPTH);
  assign push              = in_valid && in_ready;
  assign head_kept         = head_valid && !pop;
  assign held              = 2'(head_kept) + 2'(next_valid) + 2'(returning);

  assign push_to_registers = push && ram_count == '0 && held < 2'd2;
  assign push_to_ram       = push && !push_to_registers;
  assign ram_read          = ram_count != '0 && held < 2'd2;
  assign ram_write         = push_to_ram || (clear_valid && int'(clear_address) < RAM_DEPTH);

  always_comb begin
    returned.group.beam    = returning_side.beam;
    returned.group.records = returning_side.records;
    returned.group.block   = ram_read_data.block;
    returned.group.stamp   = ram_read_data.stamp;
    returned.damaged       = ram_read_uncorrectable;
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  pmt_ecc_ram #(
      .DATA_W($bits(stored_t)),
      .DEPTH (RAM_DEPTH)
  ) u_ram (
      .clk                (clk),
      .reset              (reset),
      .write_enable       (ram_write),
      .write_address      (clear_valid ? RAM_ADDRESS_W'(clear_address) : ram_write_address),
      .write_data         (clear_valid ? stored_t'('0) : {in_data.block, in_data.stamp}),
      .read_enable        (ram_read),
      .read_address       (ram_read_address),
      .read_data          (ram_read_data),
      .read_corrected     (ram_read_corrected),
      .read_uncorrectable (ram_read_uncorrectable),
      .scrub_tick         (scrub_tick),
      .scrub_corrected    (scrub_corrected),
      .scrub_uncorrectable(scrub_uncorrectable)
  );

  always_ff @(posedge clk) begin
    if (push_to_ram) begin
      side[ram_write_address] <= '{beam: in_data.beam, records: in_data.records};
    end
    if (ram_read) begin
      returning_side <= side[ram_read_address];
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      ram_write_address <= '0;
      ram_read_address  <= '0;
      ram_count         <= '0;
      returning         <= 1'b0;
    end else begin
      if (push_to_ram) begin
        ram_write_address <= next_address(ram_write_address);
      end
      if (ram_read) begin
        ram_read_address <= next_address(ram_read_address);
      end
      ram_count <= ram_count + COUNT_W'(push_to_ram) - COUNT_W'(ram_read);
      returning <= ram_read;
    end
  end

  // ---------------------------------------------------------------------------
  // Register places, in queue order
  // ---------------------------------------------------------------------------
  entry_t incoming;
  entry_t first;
  entry_t second;

  assign incoming = '{group: in_data, damaged: 1'b0};

  // A returning word never meets a valid next entry, because its read was
  // issued only when one of the two places would be free
  always_comb begin
    second = incoming;
    if (head_kept) begin
      first = head;
      if (next_valid) begin
        second = next;
      end else if (returning) begin
        second = returned;
      end
    end else if (next_valid) begin
      first = next;
    end else begin
      first = returning ? returned : incoming;
    end
  end

  always_ff @(posedge clk) begin
    if (reset) begin
      head_valid <= 1'b0;
      next_valid <= 1'b0;
    end else begin
      head_valid <= held != '0 || push_to_registers;
      next_valid <= held == 2'd2 || (held == 2'd1 && push_to_registers);
    end
  end

  always_ff @(posedge clk) begin
    head <= first;
    next <= second;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign out_valid = head_valid;
  assign out_data = head.group;
  assign out_damaged = head.damaged;
  assign count = COUNT_W'(head_valid) + COUNT_W'(next_valid) + COUNT_W'(returning) + ram_count;

  always_ff @(posedge clk) begin
    if (reset) begin
      ecc_corrected     <= 1'b0;
      ecc_uncorrectable <= 1'b0;
    end else begin
      ecc_corrected     <= ram_read_corrected || scrub_corrected;
      ecc_uncorrectable <= ram_read_uncorrectable || scrub_uncorrectable;
    end
  end

endmodule
