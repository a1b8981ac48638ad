// =============================================================================
// pmt_tb_pkg.sv : top-level testbench classes
// =============================================================================

package pmt_tb_pkg;
  import pmt_pkg::*;

  // ---------------------------------------------------------------------------
  // Register offsets used by the testbench
  // ---------------------------------------------------------------------------
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h0010;
  localparam int STATUS_READY_BIT = 8;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0024;
  localparam logic [15:0] REG_COMMIT_CONTROL = 16'h0030;
  localparam logic [15:0] REG_RING_BASE_LOW = 16'h0120;
  localparam logic [15:0] REG_RING_BASE_HIGH = 16'h0124;
  localparam logic [15:0] REG_RING_ENTRIES = 16'h0128;
  localparam logic [15:0] REG_RING_PRODUCER = 16'h012C;
  localparam logic [15:0] REG_RING_CONSUMER = 16'h0130;
  localparam logic [15:0] REG_COUNTER_INDEX = 16'h0140;
  localparam logic [15:0] REG_COUNTER_DATA = 16'h0144;
  localparam logic [15:0] REG_COUNTER_LOST = 16'h0148;
  localparam logic [15:0] REG_LOG_STATUS = 16'h0160;
  localparam logic [15:0] REG_LOG_HEAD = 16'h0164;
  localparam logic [15:0] REG_LOG_INFO = 16'h0168;
  localparam logic [15:0] REG_LOG_POP = 16'h016C;
  localparam logic [15:0] REG_LOG_OVERFLOW = 16'h0170;
  localparam logic [15:0] REG_MEASURE_CONTROL = 16'h0040;
  localparam logic [15:0] REG_MEASURE_CYCLES = 16'h0044;
  localparam logic [15:0] REG_MEASURE_BUSY = 16'h0048;

  localparam logic [31:0] CHIP_ID = 32'h504D5446;
  localparam logic [31:0] IRQ_RECORDS = 32'h00000001;

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Ingest counter and log code of a truncated frame
  localparam logic [7:0] ING_TRUNCATED = 8'd1;
  localparam logic [7:0] ING_DESTINATION_MAC = 8'd4;

  // Counters of spectra lost at full load
  localparam logic [7:0] ROB_OVERRUN = 8'd5;
  localparam logic [7:0] NRM_NO_BUFFER = 8'd1;

  // ---------------------------------------------------------------------------
  // Shared types
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned idle;
    logic [63:0] tdata;
    logic [7:0]  tkeep;
    logic        tlast;
    logic        tuser;
  } mac_beat_t;

  typedef struct {
    logic [63:0] address;
    logic [7:0]  length;
  } host_burst_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strobe;
    logic         last;
  } host_beat_t;

  typedef struct {
    int unsigned unit;
    int unsigned id;
    int unsigned beam;
    logic [31:0] value;
  } counter_value_t;

  typedef struct {
    int unsigned delay;
    logic [1:0]  resp;
  } host_response_t;

  // Error-log entry as read, or as expected with a mask on the info word
  typedef struct {
    int unsigned unit;
    int unsigned code;
    int unsigned beam;
    logic [31:0] info;
    logic [31:0] mask;
    bit          subset;
  } log_entry_t;

  `include "pmt_tb_log.svh"
  `include "pmt_tb_knobs.svh"
  `include "pmt_tb_mac_driver.svh"
  `include "pmt_tb_mac_monitor.svh"
  `include "pmt_tb_axil_driver.svh"
  `include "pmt_tb_host_port.svh"
  `include "pmt_tb_trigger_monitor.svh"
  `include "pmt_tb_scoreboard.svh"
  `include "pmt_tb_software.svh"
  `include "pmt_tb_env.svh"

endpackage
