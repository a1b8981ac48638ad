// =============================================================================
// pmt_csr_axil.sv : AXI4-Lite subordinate front end
// =============================================================================

module pmt_csr_axil
  import pmt_pkg::*;
(
    input  logic                  clk,
    input  logic                  reset,
    // Bits 1:0 of both addresses are ignored because every access is one word
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [CSR_DATA_W-1:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    output logic [           1:0] s_axil_bresp,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [CSR_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    output logic [CSR_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic                  access_valid,
    output logic                  access_write,
    output logic [CSR_ADDR_W-1:0] access_address,
    output logic [CSR_DATA_W-1:0] access_data,
    output logic [           3:0] access_strobe,
    input  logic                  access_done,
    input  logic [CSR_DATA_W-1:0] access_read_data,
    input  logic [           1:0] access_response
);

  // ---------------------------------------------------------------------------
  // Request holding registers
  // ---------------------------------------------------------------------------
  logic                  write_address_held;
  logic [CSR_ADDR_W-1:2] write_address;
  logic                  write_data_held;
  logic [CSR_DATA_W-1:0] write_data;
  logic [           3:0] write_strobe;
  logic                  read_address_held;
  logic [CSR_ADDR_W-1:2] read_address;
  logic                  start_write;
  logic                  start_read;

  assign s_axil_awready = !reset && !write_address_held;
  assign s_axil_wready = !reset && !write_data_held;
  assign s_axil_arready = !reset && !read_address_held;

  // A write ready in the same cycle as a read goes first
  assign start_write = !access_valid && write_address_held && write_data_held && !s_axil_bvalid;
  assign start_read = !access_valid && !start_write && read_address_held && !s_axil_rvalid;

  always_ff @(posedge clk) begin
    if (reset) begin
      write_address_held <= 1'b0;
      write_data_held    <= 1'b0;
      read_address_held  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        write_address_held <= 1'b1;
      end else if (access_done && access_write) begin
        write_address_held <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        write_data_held <= 1'b1;
      end else if (access_done && access_write) begin
        write_data_held <= 1'b0;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        read_address_held <= 1'b1;
      end else if (access_done && !access_write) begin
        read_address_held <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      write_address <= s_axil_awaddr[CSR_ADDR_W-1:2];
    end
    if (s_axil_wvalid && s_axil_wready) begin
      write_data   <= s_axil_wdata;
      write_strobe <= s_axil_wstrb;
    end
    if (s_axil_arvalid && s_axil_arready) begin
      read_address <= s_axil_araddr[CSR_ADDR_W-1:2];
    end
  end

  // ---------------------------------------------------------------------------
  // Access towards the register file
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      access_valid <= 1'b0;
      access_write <= 1'b0;
    end else if (access_done) begin
      access_valid <= 1'b0;
    end else if (start_write || start_read) begin
      access_valid <= 1'b1;
      access_write <= start_write;
    end
  end

  always_ff @(posedge clk) begin
    if (start_write) begin
      access_address <= {write_address, 2'b00};
      access_data    <= write_data;
      access_strobe  <= write_strobe;
    end else if (start_read) begin
      access_address <= {read_address, 2'b00};
      access_data    <= '0;
      access_strobe  <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (reset) begin
      s_axil_bvalid <= 1'b0;
      s_axil_rvalid <= 1'b0;
    end else begin
      if (access_done && access_write) begin
        s_axil_bvalid <= 1'b1;
      end else if (s_axil_bready) begin
        s_axil_bvalid <= 1'b0;
      end
      if (access_done && !access_write) begin
        s_axil_rvalid <= 1'b1;
      end else if (s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (access_done && access_write) begin
      s_axil_bresp <= access_response;
    end
    if (access_done && !access_write) begin
      s_axil_rdata <= access_read_data;
      s_axil_rresp <= access_response;
    end
  end

endmodule
