// =============================================================================
// pmt_tb_if.sv : testbench bus interfaces of pmt_top
// =============================================================================

// -----------------------------------------------------------------------------
// MAC stream
// -----------------------------------------------------------------------------
interface pmt_tb_mac_if (
    input logic clk
);
  logic        reset_n;
  logic        core_reset_n;
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tlast;
  logic [ 0:0] tuser;
endinterface

// -----------------------------------------------------------------------------
// Register port
// -----------------------------------------------------------------------------
interface pmt_tb_axil_if (
    input logic clk
);
  logic        reset_n;
  logic [15:0] awaddr;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wvalid;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [15:0] araddr;
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready;
  logic        irq;
endinterface

// -----------------------------------------------------------------------------
// Host ring write port
// -----------------------------------------------------------------------------
interface pmt_tb_host_if (
    input logic clk
);
  logic         reset_n;
  logic [ 63:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awvalid;
  logic         awready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
endinterface

// -----------------------------------------------------------------------------
// Trigger stream
// -----------------------------------------------------------------------------
interface pmt_tb_trigger_if (
    input logic clk
);
  logic        reset_n;
  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic        tlast;
endinterface
