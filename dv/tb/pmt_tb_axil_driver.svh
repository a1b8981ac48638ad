// =============================================================================
// pmt_tb_axil_driver.svh : AXI4-Lite register reads and writes
// =============================================================================

class pmt_tb_axil_driver;
  virtual pmt_tb_axil_if vif;
  semaphore lock;

  int unsigned delay_max;
  int unsigned writes;
  int unsigned reads;
  int unsigned aborted;

  function new(virtual pmt_tb_axil_if vif);
    this.vif  = vif;
    this.lock = new(1);
  endfunction

  function void drive_idle();
    vif.awvalid <= 1'b0;
    vif.awaddr  <= 'x;
    vif.wvalid  <= 1'b0;
    vif.wdata   <= 'x;
    vif.wstrb   <= 'x;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.araddr  <= 'x;
    vif.rready  <= 1'b0;
  endfunction

  function int unsigned delay();
    return $urandom_range(delay_max, 0);
  endfunction

  typedef enum {
    AW_READY,
    W_READY,
    B_VALID,
    AR_READY,
    R_VALID
  } channel_t;

  function logic sampled(channel_t channel);
    case (channel)
      AW_READY: return vif.awready;
      W_READY:  return vif.wready;
      B_VALID:  return vif.bvalid;
      AR_READY: return vif.arready;
      default:  return vif.rvalid;
    endcase
  endfunction

  // Waits for the edge at which the channel signal is sampled high; returns 0
  // if a reset was sampled first, because a reset ends the access without a
  // response.
  task automatic wait_edge(input channel_t channel, output bit ok);
    forever begin
      @(posedge vif.clk);
      if (vif.reset_n !== 1'b1) begin
        ok = 1'b0;
        return;
      end
      if (sampled(channel) === 1'b1) begin
        ok = 1'b1;
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Write
  // ---------------------------------------------------------------------------
  task automatic write(input logic [15:0] address, input logic [31:0] data, output logic [1:0] resp,
                       input logic [3:0] strobe = 4'hF);
    bit aw_ok;
    bit w_ok;
    bit b_ok;
    int unsigned aw_delay = delay();
    int unsigned w_delay = delay();
    int unsigned b_delay = delay();

    lock.get(1);
    resp = 2'bxx;
    fork
      begin
        repeat (aw_delay) @(posedge vif.clk);
        vif.awaddr  <= address;
        vif.awvalid <= 1'b1;
        wait_edge(AW_READY, aw_ok);
        vif.awvalid <= 1'b0;
        vif.awaddr  <= 'x;
      end
      begin
        repeat (w_delay) @(posedge vif.clk);
        vif.wdata  <= data;
        vif.wstrb  <= strobe;
        vif.wvalid <= 1'b1;
        wait_edge(W_READY, w_ok);
        vif.wvalid <= 1'b0;
        vif.wdata  <= 'x;
      end
    join
    if (aw_ok && w_ok) begin
      repeat (b_delay) @(posedge vif.clk);
      vif.bready <= 1'b1;
      wait_edge(B_VALID, b_ok);
      if (b_ok) resp = vif.bresp;
      vif.bready <= 1'b0;
    end
    if (!(aw_ok && w_ok && b_ok)) begin
      aborted++;
      drive_idle();
    end
    writes++;
    lock.put(1);
  endtask

  // ---------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------
  // With immediate set, AR is driven in the calling timestep, so a read
  // started as a reset ends is presented in the first cycle after it.
  task automatic read(input logic [15:0] address, output logic [31:0] data, output logic [1:0] resp,
                      input bit immediate = 1'b0);
    bit ar_ok;
    bit r_ok;
    int unsigned ar_delay = immediate ? 0 : delay();
    int unsigned r_delay = delay();

    lock.get(1);
    data = 'x;
    resp = 2'bxx;
    repeat (ar_delay) @(posedge vif.clk);
    vif.araddr  <= address;
    vif.arvalid <= 1'b1;
    wait_edge(AR_READY, ar_ok);
    vif.arvalid <= 1'b0;
    vif.araddr  <= 'x;
    if (ar_ok) begin
      repeat (r_delay) @(posedge vif.clk);
      vif.rready <= 1'b1;
      wait_edge(R_VALID, r_ok);
      if (r_ok) begin
        data = vif.rdata;
        resp = vif.rresp;
      end
      vif.rready <= 1'b0;
    end
    if (!(ar_ok && r_ok)) begin
      aborted++;
      drive_idle();
    end
    reads++;
    lock.put(1);
  endtask

  // Write that must succeed
  task automatic write_okay(input logic [15:0] address, input logic [31:0] data);
    logic [1:0] resp;
    write(address, data, resp);
    if (resp !== RESP_OKAY) begin
      pmt_tb_log::error("register driver", $sformatf(
                        "write 0x%08h to 0x%04h returned %b", data, address, resp));
    end
  endtask

  task automatic read_okay(input logic [15:0] address, output logic [31:0] data);
    logic [1:0] resp;
    read(address, data, resp);
    if (resp !== RESP_OKAY) begin
      pmt_tb_log::error("register driver", $sformatf("read of 0x%04h returned %b", address, resp));
    end
  endtask
endclass
