// =============================================================================
// pmt_tb_host_port.svh : host memory behind an AXI4 write subordinate
// =============================================================================

class pmt_tb_host_port;
  virtual pmt_tb_host_if        vif;

  // Host memory, one byte per address
  byte unsigned                 memory[longint unsigned];

  // Region that pmt_dma may write, set by the software model
  logic                  [63:0] window_base;
  longint unsigned              window_bytes;

  host_burst_t                  bursts                   [$];
  host_beat_t                   beats                    [$];
  host_response_t               responses                [$];
  int unsigned                  beats_in_burst;

  int unsigned                  aw_stall_percent;
  int unsigned                  w_stall_percent;
  int unsigned                  b_delay_min;
  int unsigned                  b_delay_max;

  int unsigned                  reset_edges;
  int unsigned                  run_edges;
  int unsigned                  outstanding;
  int unsigned                  most_outstanding;
  longint unsigned              bursts_done;
  bit                           bready_reported;

  // Error mode: the write of one record (beam, record_sequence) is answered
  // with SLVERR or DECERR and leaves host memory as it was
  typedef struct {
    int unsigned beam;
    int unsigned record_sequence;
    logic [1:0]  resp;
    int unsigned hits;
  } host_fault_t;

  host_fault_t       faults                           [$];
  logic        [1:0] failed_entries[longint unsigned];

  function new(virtual pmt_tb_host_if vif);
    this.vif = vif;
  endfunction

  function void clear();
    bursts.delete();
    beats.delete();
    responses.delete();
    beats_in_burst = 0;
    outstanding    = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks on one burst
  // ---------------------------------------------------------------------------
  function void check_burst(host_burst_t burst, logic [2:0] size, logic [1:0] kind);
    longint unsigned first = burst.address;
    longint unsigned last = first + 16 * (longint'(burst.length) + 1) - 1;
    if (size !== 3'd4 || kind !== 2'b01 || burst.length !== 8'd1) begin
      pmt_tb_log::error("host port", $sformatf(
                        "burst at 0x%h has awlen %0d awsize %0d awburst %0d, expected 1, 4, INCR",
                        burst.address,
                        burst.length,
                        size,
                        kind
                        ));
    end
    if (burst.address[4:0] != 0) begin
      pmt_tb_log::error("host port", $sformatf("burst at 0x%h is not 32-byte aligned", burst.address
                        ));
    end
    if ((first >> 12) != (last >> 12)) begin
      pmt_tb_log::error("host port", $sformatf(
                        "burst at 0x%h crosses a 4 KB boundary", burst.address));
    end
    if (window_bytes == 0 || first < window_base || last >= window_base + window_bytes) begin
      pmt_tb_log::error("host port", $sformatf(
                        "burst at 0x%h lies outside the ring 0x%h + 0x%0h bytes",
                        burst.address,
                        window_base,
                        window_bytes
                        ));
    end
  endfunction

  // Writes every complete burst whose address and data have both arrived
  function void retire();
    while (bursts.size() > 0) begin
      host_burst_t burst = bursts[0];
      int unsigned count = int'(burst.length) + 1;
      host_response_t response;
      if (beats.size() < count) return;
      for (int unsigned beat = 0; beat < count; beat++) begin
        host_beat_t data = beats.pop_front();
        if (data.last !== (beat == count - 1)) begin
          pmt_tb_log::error("host port", $sformatf(
                            "wlast is %b on beat %0d of the %0d-beat burst at 0x%h",
                            data.last,
                            beat,
                            count,
                            burst.address
                            ));
        end
        if (data.strobe !== '1) begin
          pmt_tb_log::error(
              "host port", $sformatf(
              "wstrb 0x%h on beat %0d of the burst at 0x%h", data.strobe, beat, burst.address));
        end
        for (int unsigned index = 0; index < 16; index++) begin
          if (data.strobe[index]) begin
            memory[burst.address+16*beat+index] = data.data[8*index+:8];
          end
        end
      end
      void'(bursts.pop_front());
      response.delay = $urandom_range(b_delay_max, b_delay_min);
      response.resp  = fault_response(burst.address);
      responses.push_back(response);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Channels, one step per clk edge on the sampled values
  // ---------------------------------------------------------------------------
  function void step();
    if (vif.reset_n !== 1'b1) begin
      reset_edges++;
      run_edges = 0;
      if (reset_edges > 1 && (vif.awvalid !== 1'b0 || vif.wvalid !== 1'b0)) begin
        pmt_tb_log::error("host port", "awvalid or wvalid high during the core reset");
      end
      clear();
      vif.awready <= 1'b0;
      vif.wready  <= 1'b0;
      vif.bvalid  <= 1'b0;
      vif.bresp   <= 2'b00;
      return;
    end
    reset_edges = 0;
    run_edges++;

    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      host_burst_t burst;
      burst.address = vif.awaddr;
      burst.length  = vif.awlen;
      check_burst(burst, vif.awsize, vif.awburst);
      bursts.push_back(burst);
      outstanding++;
      if (outstanding > most_outstanding) most_outstanding = outstanding;
    end
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
      host_beat_t beat;
      beat.data   = vif.wdata;
      beat.strobe = vif.wstrb;
      beat.last   = vif.wlast;
      beats.push_back(beat);
    end
    if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
      void'(responses.pop_front());
      outstanding--;
      bursts_done++;
    end
    if (run_edges > 2 && vif.bready !== 1'b1 && !bready_reported) begin
      bready_reported = 1'b1;
      pmt_tb_log::error("host port", "bready is low outside reset");
    end
    retire();

    // Responses in order, each after its own delay
    if (responses.size() > 0 && responses[0].delay > 0) responses[0].delay--;
    vif.bvalid  <= responses.size() > 0 && responses[0].delay == 0;
    vif.bresp   <= responses.size() > 0 ? responses[0].resp : 2'b00;
    vif.awready <= $urandom_range(99, 0) >= aw_stall_percent;
    vif.wready  <= $urandom_range(99, 0) >= w_stall_percent;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Error responses
  // ---------------------------------------------------------------------------
  // One line per record: beam, record_sequence and SLVERR or DECERR
  function void load_faults(string path);
    int          fd;
    string       line;
    string       kind;
    host_fault_t fault;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      pmt_tb_log::error("host port", $sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(
              line, "%d %d %s", fault.beam, fault.record_sequence, kind
          ) != 3 || (kind != "SLVERR" && kind != "DECERR")) begin
        pmt_tb_log::error("host port", $sformatf("bad line in %s: %s", path, line));
        continue;
      end
      fault.resp = kind == "SLVERR" ? 2'b10 : 2'b11;
      fault.hits = 0;
      faults.push_back(fault);
    end
    $fclose(fd);
  endfunction

  // Response of the burst just written; a failed record is taken out of
  // host memory again
  function logic [1:0] fault_response(logic [63:0] address);
    logic [255:0] value;

    if (faults.size() == 0) return 2'b00;
    void'(read_record(address, value));
    foreach (faults[index]) begin
      if (int'(value[167:160]) == faults[index].beam &&
          int'(value[255:240]) == faults[index].record_sequence) begin
        faults[index].hits++;
        for (int unsigned offset = 0; offset < 32; offset++) memory.delete(address + offset);
        failed_entries[address] = faults[index].resp;
        pmt_tb_log::note("host port", $sformatf(
                         "write of beam %0d record %0d at 0x%h answered %b",
                         faults[index].beam,
                         faults[index].record_sequence,
                         address,
                         faults[index].resp
                         ));
        return faults[index].resp;
      end
    end
    failed_entries.delete(address);
    return 2'b00;
  endfunction

  // True once for a ring entry whose write was answered with an error
  function bit take_failed(logic [63:0] address);
    if (!failed_entries.exists(address)) return 1'b0;
    failed_entries.delete(address);
    return 1'b1;
  endfunction

  function void check_faults();
    foreach (faults[index]) begin
      if (faults[index].hits != 1) begin
        pmt_tb_log::error("host port", $sformatf(
                          "the write of beam %0d record %0d was met %0d times, expected once",
                          faults[index].beam,
                          faults[index].record_sequence,
                          faults[index].hits
                          ));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Host memory access for the software model
  // ---------------------------------------------------------------------------
  // Returns 0 when a byte of the record was never written
  function bit read_record(logic [63:0] address, output logic [255:0] value);
    bit complete = 1'b1;
    value = '0;
    for (int unsigned index = 0; index < 32; index++) begin
      if (memory.exists(address + index)) value[8*index+:8] = memory[address+index];
      else complete = 1'b0;
    end
    return complete;
  endfunction
endclass
