// =============================================================================
// pmt_lpddr5_model.sv : LPDDR5 AXI4 subordinate model for testbenches
// =============================================================================

module pmt_lpddr5_model #(
    parameter int DATA_W        = 256,
    parameter int ADDR_W        = 40,
    parameter int ID_W          = 2,
    parameter int LATENCY       = 80,
    parameter int WRITE_LATENCY = 40
) (
    input logic clk,
    input logic aresetn,

    input  logic [    ID_W-1:0] awid,
    input  logic [  ADDR_W-1:0] awaddr,
    input  logic [         7:0] awlen,
    input  logic [         2:0] awsize,
    input  logic [         1:0] awburst,
    input  logic                awvalid,
    output logic                awready,
    input  logic [  DATA_W-1:0] wdata,
    input  logic [DATA_W/8-1:0] wstrb,
    input  logic                wlast,
    input  logic                wvalid,
    output logic                wready,
    output logic [    ID_W-1:0] bid,
    output logic [         1:0] bresp,
    output logic                bvalid,
    input  logic                bready,
    input  logic [    ID_W-1:0] arid,
    input  logic [  ADDR_W-1:0] araddr,
    input  logic [         7:0] arlen,
    input  logic [         2:0] arsize,
    input  logic [         1:0] arburst,
    input  logic                arvalid,
    output logic                arready,
    output logic [    ID_W-1:0] rid,
    output logic [  DATA_W-1:0] rdata,
    output logic [         1:0] rresp,
    output logic                rlast,
    output logic                rvalid,
    input  logic                rready
);

  localparam int IDS = 1 << ID_W;
  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);

  // ---------------------------------------------------------------------------
  // Fault kinds for the injection tasks
  // ---------------------------------------------------------------------------
  localparam int FAULT_SLVERR = 1;
  localparam int FAULT_DECERR = 2;
  localparam int FAULT_DROP = 3;
  localparam int FAULT_LATE = 4;
  localparam int FAULT_HOLD = 5;

  typedef struct {
    logic [ADDR_W-1:0] address;
    int                beats;
    longint            ready_time;
    logic [1:0]        resp;
    bit                dropped;
  } read_burst_t;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] address;
    int                beats;
    bit                held;
  } write_address_t;

  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strobe;
    bit                  last;
  } write_beat_t;

  typedef struct {
    longint     ready_time;
    logic [1:0] resp;
    bit         dropped;
    bit         held;
  } write_response_t;

  typedef struct {
    int kind;
    int after;
    int delay;
  } fault_t;

  // Fault on the occurrence-th burst of an ID that covers one byte address
  typedef struct {
    bit                write;
    int                id;
    logic [ADDR_W-1:0] address;
    int                occurrence;
    int                kind;
    int                delay;
    int                seen;
  } address_fault_t;

  // Last W beat of one burst held back, counted in W beats since reset
  typedef struct {
    int     id;
    longint last_beat;
    int     delay;
    bit     started;
    longint release_time;
  } write_hold_t;

  // Memory holds only written beats, and others read as a hash of the address
  logic            [DATA_W-1:0] memory              [longint];

  read_burst_t                  read_queue          [IDS]     [$];
  write_address_t               write_addresses     [  $];
  write_beat_t                  write_beats         [  $];
  write_response_t              response_queue      [IDS]     [$];
  fault_t                       read_faults         [IDS]     [$];
  fault_t                       write_faults        [IDS]     [$];
  int                           read_accepted       [IDS];
  int                           write_accepted      [IDS];
  address_fault_t               address_faults      [  $];
  int                           address_faults_hit;

  // Held W beats, and addresses of the held ID presented after the hold and
  // before the held burst's response
  write_hold_t                  write_holds         [  $];
  longint                       write_beats_claimed;
  longint                       write_beats_taken;
  bit                           hold_watch;
  int                           hold_watch_id;
  bit                           hold_watch_reported;
  int                           hold_overtakes;

  longint                       cycle;
  longint unsigned              random_state;
  int                           stall_percent;
  int                           seed;
  bit                           fair_reads;
  bit                           read_busy;
  int                           read_id;
  int                           read_beat;

  // Stray response beats for IDs with nothing outstanding, sent by a faulty
  // controller
  int                           stray_reads         [  $];
  int                           stray_writes        [  $];
  bit                           read_stray;
  bit                           write_stray;
  int                           strays_sent;

  // Write addresses and B responses of one ID held back by the testbench
  int                           held_address_id;
  int                           held_response_id;

  // Statistics for the testbench
  longint                       read_bursts;
  longint                       write_bursts;
  longint                       read_beats;
  longint                       write_beats_total;
  longint                       dropped_responses;

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  function automatic longint unsigned mix(input longint unsigned value);
    longint unsigned z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic int unsigned next_random();
    random_state = mix(random_state);
    return random_state[31:0];
  endfunction

  function automatic bit stall();
    return int'(next_random() % 100) < stall_percent;
  endfunction

  function automatic logic [DATA_W-1:0] power_up_beat(input longint index);
    logic [DATA_W-1:0] value;
    for (int word = 0; word < DATA_W / 64; word++) begin
      value[word*64+:64] = mix(longint'(index) * 8 + word + longint'(seed) * 64'h1000_0000_0000);
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Testbench access
  // ---------------------------------------------------------------------------
  // Fault on the burst accepted after `after` further bursts of the ID
  task automatic inject_read_error(input int id, input int kind, input int after,
                                   input int delay = 0);
    fault_t fault;
    fault.kind  = kind;
    fault.after = read_accepted[id] + after;
    fault.delay = delay;
    read_faults[id].push_back(fault);
  endtask

  task automatic inject_write_error(input int id, input int kind, input int after,
                                    input int delay = 0);
    fault_t fault;
    fault.kind  = kind;
    fault.after = write_accepted[id] + after;
    fault.delay = delay;
    write_faults[id].push_back(fault);
  endtask

  // One fault per line: R or W, ID, hex byte address, occurrence from 1, kind
  // (SLVERR, DECERR, DROP, LATE or HOLD) and the extra delay of a LATE
  // response. HOLD keeps WREADY low for the last W beat of a write burst for
  // that many cycles, counted from the beat before it, so its response comes
  // late as well.
  task automatic load_address_faults(input string path);
    int             fd;
    string          line;
    string          channel;
    string          kind;
    address_fault_t fault;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "lpddr5 model: cannot open fault file %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(
              line,
              "%s %d %h %d %s %d",
              channel,
              fault.id,
              fault.address,
              fault.occurrence,
              kind,
              fault.delay
          ) != 6) begin
        $fatal(1, "lpddr5 model: bad line in %s: %s", path, line);
      end
      fault.write = channel == "W";
      fault.seen  = 0;
      case (kind)
        "SLVERR": fault.kind = FAULT_SLVERR;
        "DECERR": fault.kind = FAULT_DECERR;
        "DROP":   fault.kind = FAULT_DROP;
        "LATE":   fault.kind = FAULT_LATE;
        "HOLD":   fault.kind = FAULT_HOLD;
        default:  $fatal(1, "lpddr5 model: unknown fault kind %s in %s", kind, path);
      endcase
      if (channel != "R" && channel != "W")
        $fatal(1, "lpddr5 model: bad channel %s in %s", channel, path);
      if (fault.kind == FAULT_HOLD && channel != "W")
        $fatal(1, "lpddr5 model: HOLD on a read in %s", path);
      address_faults.push_back(fault);
    end
    $fclose(fd);
    $display("lpddr5 model: %0d address faults from %s", address_faults.size(), path);
  endtask

  // Kind of the address fault that hits this burst, 0 for none. HOLD faults
  // are looked up when the write address is taken, the others when the burst
  // is complete.
  function automatic int address_fault(input bit write, input int id,
                                       input logic [ADDR_W-1:0] address, input int beats,
                                       output int delay, input bit hold = 1'b0);
    int kind = 0;
    delay = 0;
    foreach (address_faults[index]) begin
      if ((address_faults[index].kind == FAULT_HOLD) != hold) continue;
      if (address_faults[index].write == write && address_faults[index].id == id &&
          address_faults[index].address >= address &&
          address_faults[index].address < address + ADDR_W'(beats * BEAT_BYTES)) begin
        address_faults[index].seen++;
        if (address_faults[index].seen == address_faults[index].occurrence) begin
          kind  = address_faults[index].kind;
          delay = address_faults[index].delay;
          address_faults_hit++;
          $display("lpddr5 model: %s fault %0d on ID %0d at 0x%h (occurrence %0d) at cycle %0d",
                   write ? "write" : "read", kind, id, address, address_faults[index].seen, cycle);
        end
      end
    end
    return kind;
  endfunction

  function automatic logic [DATA_W-1:0] peek(input logic [ADDR_W-1:0] address);
    longint index;
    index = longint'(address >> BEAT_SHIFT);
    if (memory.exists(index)) begin
      return memory[index];
    end
    return power_up_beat(index);
  endfunction

  function automatic bit written(input logic [ADDR_W-1:0] address);
    return memory.exists(longint'(address >> BEAT_SHIFT));
  endfunction

  task automatic set_stall_percent(input int percent);
    stall_percent = percent;
  endtask

  // While an ID's addresses are held, AW takes only the other IDs. Pass -1 to
  // release.
  task automatic hold_writes(input int address_id, input int response_id);
    held_address_id  = address_id;
    held_response_id = response_id;
  endtask

  // One R or B beat for the ID, sent once the ID has nothing outstanding
  task automatic send_stray(input bit write, input int id);
    if (write) stray_writes.push_back(id);
    else stray_reads.push_back(id);
  endtask

  function automatic bit write_idle(input int id);
    if (response_queue[id].size() > 0 || (awvalid && int'(awid) == id)) return 1'b0;
    foreach (write_addresses[index]) if (int'(write_addresses[index].id) == id) return 1'b0;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task automatic check_burst(input string channel, input logic [ADDR_W-1:0] address,
                             input logic [7:0] len, input logic [2:0] size,
                             input logic [1:0] burst);
    int first_offset;
    int bytes;
    first_offset = int'(address[11:0]);
    bytes        = (int'(len) + 1) * BEAT_BYTES;
    if (size != 3'(BEAT_SHIFT) || burst != 2'd1) begin
      $fatal(1, "lpddr5 model: %s burst at 0x%h has size %0d burst %0d", channel, address, size,
             burst);
    end
    if (address[BEAT_SHIFT-1:0] != '0) begin
      $fatal(1, "lpddr5 model: %s burst at 0x%h is not beat aligned", channel, address);
    end
    if (first_offset + bytes > 4096) begin
      $fatal(1, "lpddr5 model: %s burst at 0x%h of %0d beats crosses a 4 KB boundary", channel,
             address, int'(len) + 1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Channel model
  // ---------------------------------------------------------------------------
  string fault_path;

  initial begin
    seed          = 1;
    stall_percent = 20;
    fair_reads    = $test$plusargs("lpddr5_fair_reads");
    void'($value$plusargs("lpddr5_seed=%d", seed));
    void'($value$plusargs("lpddr5_stall=%d", stall_percent));
    random_state = mix(longint'(seed));
    address_faults_hit = 0;
    held_address_id    = -1;
    held_response_id   = -1;
    if ($value$plusargs("lpddr5_faults=%s", fault_path)) load_address_faults(fault_path);
  end

  always @(posedge clk) begin
    if (!aresetn) begin
      for (int id = 0; id < IDS; id++) begin
        read_queue[id].delete();
        response_queue[id].delete();
      end
      write_addresses.delete();
      write_beats.delete();
      write_holds.delete();
      write_beats_claimed = 0;
      write_beats_taken   = 0;
      hold_watch          = 1'b0;
      read_busy           = 1'b0;
      read_stray          = 1'b0;
      write_stray         = 1'b0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      cycle = 0;
    end else begin
      cycle++;

      // Read addresses
      if (arvalid && arready) begin
        read_burst_t burst;
        check_burst("read", araddr, arlen, arsize, arburst);
        burst.address    = araddr;
        burst.beats      = int'(arlen) + 1;
        burst.ready_time = cycle + LATENCY;
        burst.resp       = 2'd0;
        burst.dropped    = 1'b0;
        begin
          int delay;
          case (address_fault(
              1'b0, int'(arid), araddr, burst.beats, delay
          ))
            FAULT_SLVERR: burst.resp = 2'd2;
            FAULT_DECERR: burst.resp = 2'd3;
            FAULT_DROP: burst.dropped = 1'b1;
            FAULT_LATE: burst.ready_time += delay;
            default: ;
          endcase
        end
        for (int index = 0; index < read_faults[arid].size(); index++) begin
          fault_t fault;
          fault = read_faults[arid][index];
          if (fault.after == read_accepted[arid]) begin
            case (fault.kind)
              FAULT_SLVERR: burst.resp = 2'd2;
              FAULT_DECERR: burst.resp = 2'd3;
              FAULT_DROP: burst.dropped = 1'b1;
              FAULT_LATE: burst.ready_time += fault.delay;
              default: ;
            endcase
          end
        end
        read_accepted[arid]++;
        read_queue[arid].push_back(burst);
        read_bursts++;
      end

      // Write addresses and data
      if (awvalid && awready) begin
        write_address_t request;
        check_burst("write", awaddr, awlen, awsize, awburst);
        request.id      = awid;
        request.address = awaddr;
        request.beats   = int'(awlen) + 1;
        request.held    = 1'b0;
        begin
          write_hold_t hold;
          if (address_fault(
                  1'b1, int'(awid), awaddr, request.beats, hold.delay, 1'b1
              ) == FAULT_HOLD) begin
            hold.id        = int'(awid);
            hold.last_beat = write_beats_claimed + request.beats - 1;
            hold.started   = 1'b0;
            request.held   = 1'b1;
            write_holds.push_back(hold);
          end
        end
        write_beats_claimed += request.beats;
        write_addresses.push_back(request);
      end
      if (wvalid && wready) begin
        write_beat_t beat;
        beat.data   = wdata;
        beat.strobe = wstrb;
        beat.last   = wlast;
        write_beats.push_back(beat);
        write_beats_total++;
        write_beats_taken++;
      end

      // Complete write bursts in address order
      while (write_addresses.size() > 0 && write_beats.size() >= write_addresses[0].beats) begin
        write_address_t  request;
        write_response_t response;
        request = write_addresses.pop_front();
        for (int beat = 0; beat < request.beats; beat++) begin
          write_beat_t              data_beat;
          longint                   index;
          logic        [DATA_W-1:0] old_value;
          data_beat = write_beats.pop_front();
          if (data_beat.last != (beat == request.beats - 1)) begin
            $fatal(1, "lpddr5 model: WLAST at beat %0d of a %0d-beat burst", beat, request.beats);
          end
          index     = longint'((request.address >> BEAT_SHIFT) + beat);
          old_value = memory.exists(index) ? memory[index] : power_up_beat(index);
          for (int lane = 0; lane < DATA_W / 8; lane++) begin
            if (data_beat.strobe[lane]) begin
              old_value[lane*8+:8] = data_beat.data[lane*8+:8];
            end
          end
          memory[index] = old_value;
        end
        response.ready_time = cycle + WRITE_LATENCY;
        response.resp       = 2'd0;
        response.dropped    = 1'b0;
        response.held       = request.held;
        begin
          int delay;
          case (address_fault(
              1'b1, int'(request.id), request.address, request.beats, delay
          ))
            FAULT_SLVERR: response.resp = 2'd2;
            FAULT_DECERR: response.resp = 2'd3;
            FAULT_DROP: response.dropped = 1'b1;
            FAULT_LATE: response.ready_time += delay;
            default: ;
          endcase
        end
        for (int index = 0; index < write_faults[request.id].size(); index++) begin
          fault_t fault;
          fault = write_faults[request.id][index];
          if (fault.after == write_accepted[request.id]) begin
            case (fault.kind)
              FAULT_SLVERR: response.resp = 2'd2;
              FAULT_DECERR: response.resp = 2'd3;
              FAULT_DROP: response.dropped = 1'b1;
              FAULT_LATE: response.ready_time += fault.delay;
              default: ;
            endcase
          end
        end
        write_accepted[request.id]++;
        response_queue[request.id].push_back(response);
        write_bursts++;
      end

      // Read data one burst at a time, IDs in random order, in order per ID
      if (rvalid && rready && read_stray) begin
        read_stray = 1'b0;
      end else if (rvalid && rready) begin
        read_beats++;
        read_beat++;
        if (read_beat == read_queue[read_id][0].beats) begin
          void'(read_queue[read_id].pop_front());
          read_busy = 1'b0;
        end
      end
      if (!(rvalid && !rready)) begin
        rvalid <= 1'b0;
        if (!read_busy) begin
          int start;
          int ready_ids[$];
          start = int'(next_random() % IDS);
          ready_ids.delete();
          for (int step = 0; step < IDS; step++) begin
            int id;
            id = (start + step) % IDS;
            if (read_queue[id].size() > 0 && !read_queue[id][0].dropped &&
                read_queue[id][0].ready_time <= cycle) begin
              ready_ids.push_back(id);
            end
          end

          // The first ready ID from a random start favours an ID that follows
          // idle ones, which can starve the other read ID for 100 cycles and
          // more. A case with a short response timeout picks among the ready
          // IDs with equal chances.
          if (ready_ids.size() > 0) begin
            read_busy = 1'b1;
            read_id   = fair_reads ? ready_ids[start%ready_ids.size()] : ready_ids[0];
            read_beat = 0;
          end
        end
        if (read_busy && !stall()) begin
          logic [ADDR_W-1:0] address;
          address = read_queue[read_id][0].address + ADDR_W'(read_beat * BEAT_BYTES);
          rvalid <= 1'b1;
          rid    <= ID_W'(read_id);
          rdata  <= peek(address);
          rresp  <= read_queue[read_id][0].resp;
          rlast  <= read_beat == read_queue[read_id][0].beats - 1;
        end

        // Stray read beat
        if (!read_busy && stray_reads.size() > 0 && read_queue[stray_reads[0]].size() == 0 &&
            !(arvalid && int'(arid) == stray_reads[0])) begin
          rvalid <= 1'b1;
          rid    <= ID_W'(stray_reads[0]);
          rdata  <= '0;
          rresp  <= 2'd0;
          rlast  <= 1'b1;
          read_stray = 1'b1;
          strays_sent++;
          $display("lpddr5 model: stray R beat on ID %0d at cycle %0d", stray_reads[0], cycle);
          void'(stray_reads.pop_front());
        end
      end

      // Write responses
      if (bvalid && bready && write_stray) begin
        write_stray = 1'b0;
      end else if (bvalid && bready) begin
        if (response_queue[bid][0].held) begin
          hold_watch = 1'b0;
          $display("lpddr5 model: response of the held burst on ID %0d at cycle %0d", bid, cycle);
        end
        void'(response_queue[bid].pop_front());
      end
      if (!(bvalid && !bready)) begin
        int start;
        bit found;
        bvalid <= 1'b0;
        found = 1'b0;
        start = int'(next_random() % IDS);
        for (int step = 0; step < IDS && !found; step++) begin
          int id;
          id = (start + step) % IDS;
          if (response_queue[id].size() > 0 && !response_queue[id][0].dropped &&
              response_queue[id][0].ready_time <= cycle && id != held_response_id) begin
            found = 1'b1;
            if (!stall()) begin
              bvalid <= 1'b1;
              bid    <= ID_W'(id);
              bresp  <= response_queue[id][0].resp;
            end
          end
        end

        // Stray write response
        if (!found && stray_writes.size() > 0 && write_idle(stray_writes[0])) begin
          bvalid <= 1'b1;
          bid    <= ID_W'(stray_writes[0]);
          bresp  <= 2'd0;
          write_stray = 1'b1;
          strays_sent++;
          $display("lpddr5 model: stray B beat on ID %0d at cycle %0d", stray_writes[0], cycle);
          void'(stray_writes.pop_front());
        end
      end

      // Held last W beat. Once the hold ends, the ID has timed out, so no
      // address of it may be presented before the held burst's response.
      if (hold_watch && awvalid && int'(awid) == hold_watch_id && !hold_watch_reported) begin
        hold_watch_reported = 1'b1;
        hold_overtakes++;
        $display(
            "lpddr5 model: address 0x%h on ID %0d presented at cycle %0d, before the held burst's response",
            awaddr, awid, cycle);
      end
      if (write_holds.size() > 0 && !write_holds[0].started) begin
        if (write_beats_taken > write_holds[0].last_beat) begin
          $fatal(1, "lpddr5 model: the last W beat of the held burst passed before its address");
        end
        if (write_beats_taken == write_holds[0].last_beat) begin
          write_holds[0].started = 1'b1;
          write_holds[0].release_time = cycle + write_holds[0].delay;
          $display("lpddr5 model: last W beat on ID %0d held for %0d cycles at cycle %0d",
                   write_holds[0].id, write_holds[0].delay, cycle);
        end
      end
      if (write_holds.size() > 0 && write_holds[0].started && cycle >= write_holds[0].release_time) begin
        hold_watch          = 1'b1;
        hold_watch_id       = write_holds[0].id;
        hold_watch_reported = 1'b0;
        void'(write_holds.pop_front());
      end

      arready <= !stall();
      if (held_address_id >= 0) begin
        awready <= awvalid && !awready && int'(awid) != held_address_id;
      end else begin
        awready <= !stall();
      end
      wready <= !stall() && !(write_holds.size() > 0 && write_holds[0].started);
    end
  end

endmodule
