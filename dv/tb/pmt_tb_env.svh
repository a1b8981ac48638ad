// =============================================================================
// pmt_tb_env.svh : testbench components and the steps of a test
// =============================================================================

class pmt_tb_env;
  virtual pmt_tb_mac_if     mac_vif;
  virtual pmt_tb_axil_if    axil_vif;
  virtual pmt_tb_host_if    host_vif;
  virtual pmt_tb_trigger_if trigger_vif;

  pmt_tb_knobs              knobs;
  pmt_tb_mac_driver         mac;
  pmt_tb_mac_monitor        mac_monitor;
  pmt_tb_axil_driver        registers;
  pmt_tb_host_port          host;
  pmt_tb_trigger_monitor    trigger;
  pmt_tb_scoreboard         scoreboard;
  pmt_tb_software           software;

  // Counters from the model, and the truncated frame that a reset leaves
  // (count and log info, -1 = not checked)
  counter_value_t           expected_counters[$];
  log_entry_t               expected_log     [$];
  bit                       check_log;
  int                       truncated_count       = -1;
  int                       truncated_info        = -1;
  int                       log_overflow          = -1;

  // With truncated_max set, truncated_count is the lowest count allowed
  int                       truncated_max         = -1;
  int unsigned              truncated_seen;

  // A counter whose value depends on timing, so the model cannot give it,
  // which must count at least once in some beam (unit 0 = none)
  int unsigned              nonzero_unit;
  int unsigned              nonzero_id;
  int unsigned              truncated_logged;

  // End of a run: every expected record seen and settle_cycles more, or no
  // record at all for quiet_limit cycles after the last beat
  int unsigned              settle_cycles         = 10000;
  int unsigned              quiet_limit           = 150000;

  function new(virtual pmt_tb_mac_if mac_vif, virtual pmt_tb_axil_if axil_vif,
               virtual pmt_tb_host_if host_vif, virtual pmt_tb_trigger_if trigger_vif);
    this.mac_vif     = mac_vif;
    this.axil_vif    = axil_vif;
    this.host_vif    = host_vif;
    this.trigger_vif = trigger_vif;
    knobs            = new();
    mac              = new(mac_vif);
    mac_monitor      = new(mac_vif);
    registers        = new(axil_vif);
    host             = new(host_vif);
    trigger          = new(trigger_vif);
    scoreboard       = new();
    software         = new(axil_vif, registers, host, scoreboard);
  endfunction

  // ---------------------------------------------------------------------------
  // Random settings of the run
  // ---------------------------------------------------------------------------
  function void setup(int unsigned seed, bit heavy);
    knobs.srandom(seed);
    knobs.heavy = heavy;
    if (knobs.randomize() == 0) pmt_tb_log::error("env", "knob randomization failed");
    knobs.print();
    mac.gap_percent       = knobs.mac_gap_percent;
    mac.gap_max           = knobs.mac_gap_max;
    host.aw_stall_percent = knobs.host_aw_stall_percent;
    host.w_stall_percent  = knobs.host_w_stall_percent;
    host.b_delay_max      = knobs.host_b_delay_max;
    registers.delay_max   = knobs.axil_delay_max;
    software.poll_min     = knobs.poll_min;
    software.poll_max     = knobs.poll_max;
    software.batch_max    = knobs.consume_batch_max;
    trigger.ready_percent = knobs.trigger_ready_percent;
  endfunction

  task start();
    registers.drive_idle();
    fork
      mac.run();
      mac_monitor.run();
      host.run();
      trigger.run();
      software.run();
    join_none
  endtask

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  task automatic hold_cycles(int unsigned cycles);
    fork
      repeat (cycles) @(posedge axil_vif.clk);
      repeat (cycles) @(posedge mac_vif.clk);
    join
  endtask

  task automatic reset_both(int unsigned cycles);
    @(posedge mac_vif.clk);
    mac_vif.reset_n <= 1'b0;
    mac.reset_begin();
    @(posedge axil_vif.clk);
    axil_vif.reset_n <= 1'b0;
    hold_cycles(cycles);
    @(posedge mac_vif.clk);
    mac_vif.reset_n <= 1'b1;
    mac.reset_end();
    @(posedge axil_vif.clk);
    axil_vif.reset_n <= 1'b1;
    software.forget();
  endtask

  // MAC domain alone; the next frame is offered in the first cycle after it
  task automatic mac_reset(int unsigned cycles);
    @(posedge mac_vif.clk);
    mac_vif.reset_n <= 1'b0;
    mac.reset_begin();
    pmt_tb_log::note(
        "env", $sformatf(
        "MAC reset, %0d frames done, %0d frames cut so far", mac.frames_done, mac.frames_cut));
    hold_cycles(cycles);
    @(posedge mac_vif.clk);
    mac_vif.reset_n <= 1'b1;
    mac.reset_end();
    pmt_tb_log::note("env", "MAC reset released, next frame offered");
  endtask

  // Core domain alone. The MAC keeps offering its beat throughout. A register
  // read is presented in the first cycle after the reset.
  task automatic core_reset(int unsigned cycles);
    logic [31:0] id;
    logic [ 1:0] resp;

    software.pause();
    @(posedge axil_vif.clk);
    axil_vif.reset_n <= 1'b0;
    pmt_tb_log::note(
        "env", $sformatf(
        "core reset in frame %0d after %0d of its beats", mac.frames_done, mac.frame_beats));
    hold_cycles(cycles);
    @(posedge axil_vif.clk);
    axil_vif.reset_n <= 1'b1;
    software.forget();
    registers.read(REG_ID, id, resp, 1'b1);
    if (resp !== RESP_OKAY || id !== CHIP_ID) begin
      pmt_tb_log::error(
          "env", $sformatf(
          "ID read presented in the first cycle after the core reset gave 0x%h (%b)", id, resp));
    end else begin
      pmt_tb_log::note("env", "ID read in the first cycle after the core reset returned PMTF");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Resets close together
  // ---------------------------------------------------------------------------
  // MAC resets: the first in frame cut_frame, two more while TREADY is still
  // low after the reset before (no beat of the next frame taken in between),
  // and the last in the cycle after the first beat of that frame is taken,
  // which cuts it. A beat is offered in the first cycle after each.
  localparam int unsigned HANDSHAKE_LIMIT = 64;
  localparam int unsigned HANDSHAKE_RESETS[2] = '{1, 4};

  task automatic mac_resets_close(int unsigned cut_frame);
    int unsigned     cut_before = mac.frames_cut;
    longint unsigned accepted;
    int unsigned     waited = 0;

    if (mac.frames_done != cut_frame || mac.frame_beats == 0) begin
      pmt_tb_log::error("env", $sformatf("the first MAC reset is not inside frame %0d", cut_frame));
    end
    mac_reset(12);

    // Resets two and five cycles into the handshake of the one before
    foreach (HANDSHAKE_RESETS[index]) begin
      accepted = mac.beats_accepted;
      repeat (HANDSHAKE_RESETS[index]) @(posedge mac_vif.clk);
      mac_reset(6);
      if (mac.beats_accepted != accepted || mac.frames_cut != cut_before + 1) begin
        pmt_tb_log::error("env", $sformatf(
                          "a beat was taken before the MAC reset %0d cycles into the handshake (%0d frames cut)",
                          HANDSHAKE_RESETS[index] + 1,
                          mac.frames_cut - cut_before
                          ));
      end
    end

    // Last reset as soon as TREADY has taken the offered beat
    accepted = mac.beats_accepted;
    while (mac.beats_accepted == accepted && waited < HANDSHAKE_LIMIT) begin
      @(posedge mac_vif.clk);
      waited++;
    end
    mac_reset(12);
    pmt_tb_log::note("env", $sformatf(
                     "last MAC reset after %0d beats of frame %0d, %0d mac_clk cycles after the one before",
                     mac.beats_accepted - accepted,
                     cut_frame + 1,
                     waited
                     ));
    if (mac.beats_accepted == accepted || mac.frames_cut != cut_before + 2) begin
      pmt_tb_log::error("env", $sformatf(
                        "the last MAC reset did not cut frame %0d (%0d beats taken, %0d frames cut)",
                        cut_frame + 1,
                        mac.beats_accepted - accepted,
                        mac.frames_cut - cut_before
                        ));
    end
  endtask

  // A core reset inside a MAC reset. The MAC reset cuts the frame on the
  // stream and outlasts the core reset by mac_after cycles, so that the
  // counter clear has ended when the frame offered in its first cycle is
  // counted. The stream then holds at the next frame start.
  task automatic mac_and_core_reset(int unsigned core_cycles, int unsigned mac_after);
    logic [31:0] id;
    logic [ 1:0] resp;

    @(posedge mac_vif.clk);
    mac_vif.reset_n <= 1'b0;
    mac.reset_begin();
    pmt_tb_log::note(
        "env", $sformatf(
        "MAC reset in frame %0d, %0d frames cut so far", mac.frames_done, mac.frames_cut));
    repeat (4) @(posedge mac_vif.clk);

    software.pause();
    @(posedge axil_vif.clk);
    axil_vif.reset_n <= 1'b0;
    pmt_tb_log::note("env", "core reset inside the MAC reset");
    hold_cycles(core_cycles);
    @(posedge axil_vif.clk);
    axil_vif.reset_n <= 1'b1;
    software.forget();
    registers.read(REG_ID, id, resp, 1'b1);
    if (resp !== RESP_OKAY || id !== CHIP_ID) begin
      pmt_tb_log::error(
          "env", $sformatf(
          "ID read presented in the first cycle after the core reset gave 0x%h (%b)", id, resp));
    end

    repeat (mac_after) @(posedge mac_vif.clk);
    mac.hold = 1'b1;
    @(posedge mac_vif.clk);
    mac_vif.reset_n <= 1'b1;
    mac.reset_end();
    pmt_tb_log::note("env", "MAC reset released after the core reset, next frame offered");
  endtask

  // Beats of a case on a core that is already configured. The case must give
  // no record and no trigger message, so any that leaves the chip fails.
  task automatic load_stream(string folder);
    int unsigned beats;
    int unsigned records;
    int unsigned messages;

    mac.hold = 1'b1;
    wait_frame_start();
    beats    = mac.load({folder, "/mac_beats.txt"});
    records  = scoreboard.load({folder, "/records.txt"});
    messages = trigger.load({folder, "/triggers.txt"});
    if (records != 0 || messages != 0) begin
      pmt_tb_log::error("env", $sformatf(
                        "stream %s expects %0d records and %0d messages", folder, records, messages
                        ));
    end
    pmt_tb_log::note("env", $sformatf("stream %s: %0d beats on the configured core", folder, beats
                     ));
    mac.hold = 1'b0;
  endtask

  // Expected counter value set or added after a case is loaded
  function void expect_counter(int unsigned unit, int unsigned id, int unsigned beam,
                               logic [31:0] value);
    foreach (expected_counters[index]) begin
      if (expected_counters[index].unit == unit && expected_counters[index].id == id &&
          expected_counters[index].beam == beam) begin
        expected_counters[index].value = value;
        return;
      end
    end
    expected_counters.push_back('{unit: unit, id: id, beam: beam, value: value});
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration and traffic
  // ---------------------------------------------------------------------------
  task automatic apply_registers(string path);
    int                 fd;
    string              line;
    logic        [31:0] address;
    logic        [31:0] data;
    int unsigned        count = 0;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      pmt_tb_log::error("env", $sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%h %h", address, data) != 2) begin
        pmt_tb_log::error("env", $sformatf("bad line in %s: %s", path, line));
        continue;
      end
      registers.write_okay(address[15:0], data);
      software.observe_write(address[15:0], data);
      count++;
    end
    $fclose(fd);
    registers.write_okay(REG_IRQ_ENABLE, IRQ_RECORDS);
    pmt_tb_log::note("env", $sformatf(
                     "%0d register writes from %s, ring of %0d entries at 0x%h",
                     count,
                     path,
                     software.ring_entries,
                     software.ring_base
                     ));
  endtask

  // Build options of the design under test
  bit built_coincidence = 1'b1;
  bit built_zero_dm     = 1'b1;

  task automatic check_id();
    logic [31:0] id;
    logic [31:0] build;
    logic [31:0] want = {
      6'b0, built_zero_dm, built_coincidence, 8'(NUM_GROUPS), 8'(NUM_SUBBANDS), 8'(NUM_BEAMS)
    };

    registers.read_okay(REG_ID, id);
    if (id !== CHIP_ID) pmt_tb_log::error("env", $sformatf("ID reads 0x%h", id));
    registers.read_okay(REG_BUILD, build);
    if (build !== want)
      pmt_tb_log::error("env", $sformatf("BUILD reads 0x%h, expected 0x%h", build, want));
  endtask

  // Loads one test case. The stream is held until the configuration is
  // written.
  task automatic load_case(string folder);
    int unsigned beats;
    int unsigned records;
    int unsigned messages;

    mac.hold = 1'b1;
    wait_frame_start();
    beats    = mac.load({folder, "/mac_beats.txt"});
    records  = scoreboard.load({folder, "/records.txt"});
    messages = trigger.load({folder, "/triggers.txt"});
    load_counters({folder, "/counters.txt"});
    check_expectations({folder, "/expectations.txt"});
    load_log({folder, "/log.txt"});
    load_required({folder, "/required.txt"});
    load_log_overflow({folder, "/log_overflow.txt"});
    pmt_tb_log::note("env", $sformatf(
                     "case %s: %0d beats, %0d expected records, %0d expected trigger messages, %0d expected counters",
                     folder,
                     beats,
                     records,
                     messages,
                     expected_counters.size()
                     ));
    // Table writes are refused until the RAM clears after a core reset have
    // ended (Interface Specification, registers, reset)
    wait_ready();
    apply_registers({folder, "/registers.txt"});
    software.enabled = 1'b1;
    mac.hold         = 1'b0;
    fork
      run_actions({folder, "/actions.txt"});
    join_none
  endtask

  // ---------------------------------------------------------------------------
  // Steps in mid-run (actions.txt of the case)
  // ---------------------------------------------------------------------------
  //   hold FRAME        hold the stream before frame FRAME (from 0)
  //   drain BLOCKS      wait until stage 2 has finished BLOCKS beam-blocks of
  //                     every beam, then for the rest of the pipeline
  //   commit_wait       wait until no commit is pending and the inactive
  //                     bank is free
  //   write ADDR DATA   register write that must return OKAY
  //   inject RAM BITS [WORD]
  //                     flip BITS bits of every word of a RAM, or of one word
  //   arm RAM BEAM SEQ WORD
  //                     double-bit error in the pool word WORD or the queue
  //                     entry of slot SEQ of BEAM when it passes (tb_pmt_top)
  //   dram_stall PERCENT
  //                     LPDDR5 model stalls PERCENT % of cycles from now on
  //   dram_stray CHANNEL ID
  //                     LPDDR5 model sends one R or B beat for ID, which has
  //                     nothing outstanding
  //   wait CYCLES       wait core cycles
  //   resume            release the stream
  //   write_resp ADDR DATA RESP [STROBE]
  //                     register write that must return RESP (decimal)
  //   bank_wait CYCLES  wait until no commit is pending and STATUS.BANK_BUSY
  //                     is clear, for at most CYCLES core cycles
  //   log_drain CYCLES  empty the error log every 200 core cycles for CYCLES
  //                     cycles, while the ring service is paused
  //   commit_poll CONTROL FIRST PASSED BOUND
  //                     write COMMIT_CONTROL with the stream running and read
  //                     the commit state until after the flip (commit_poll)
  // The ring service pauses from hold to resume.
  string       inject_ram;
  int unsigned inject_bits;
  int          inject_word;
  bit          inject_pending;
  string       arm_ram;
  int unsigned arm_beam;
  int unsigned arm_seq;
  int unsigned arm_word;
  bit          arm_pending;
  int unsigned dram_stall_percent;
  bit          dram_stall_pending;
  bit          dram_stray_write;
  int unsigned dram_stray_id;
  bit          dram_stray_pending;

  localparam int unsigned SB2_BLOCKS = 0;
  localparam int unsigned STATUS_BANK_BUSY = 9;
  localparam int unsigned DRAIN_SETTLE = 20000;

  task automatic run_actions(string path);
    int                 fd;
    string              line;
    string              command;
    string              name;
    int unsigned        number;
    int                 word;
    logic        [31:0] address;
    logic        [31:0] data;
    logic        [31:0] value;
    logic        [ 1:0] resp;

    fd = $fopen(path, "r");
    if (fd == 0) return;
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%s", command) != 1) begin
        pmt_tb_log::error("env", $sformatf("bad line in %s: %s", path, line));
        continue;
      end
      case (command)
        "hold": begin
          void'($sscanf(line, "hold %d", number));
          wait_frame(number - 1, 1);
          mac.hold = 1'b1;
          wait_frame_start();
          software.pause();
          pmt_tb_log::note("env", $sformatf("stream held before frame %0d", number));
        end
        "drain": begin
          void'($sscanf(line, "drain %d", number));
          for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) begin
            do begin
              repeat (500) @(posedge axil_vif.clk);
              read_counter(UNIT_SB2, SB2_BLOCKS, beam, value, resp);
            end while (value < number);
          end
          repeat (DRAIN_SETTLE) @(posedge axil_vif.clk);
        end
        "commit_wait": begin
          do begin
            repeat (100) @(posedge axil_vif.clk);
            registers.read_okay(REG_COMMIT_CONTROL, value);
          end while (value[0] !== 1'b0);
          do begin
            registers.read_okay(REG_STATUS, value);
            if (value[STATUS_BANK_BUSY] !== 1'b0) repeat (100) @(posedge axil_vif.clk);
          end while (value[STATUS_BANK_BUSY] !== 1'b0);
        end
        "write": begin
          if ($sscanf(line, "write %h %h", address, data) != 2) begin
            pmt_tb_log::error("env", $sformatf("bad line in %s: %s", path, line));
          end
          registers.write_okay(address[15:0], data);
        end
        "inject": begin
          if ($sscanf(line, "inject %s %d %d", name, number, word) != 3) word = -1;
          inject_ram     = name;
          inject_bits    = number;
          inject_word    = word;
          inject_pending = 1'b1;
          while (inject_pending) @(posedge axil_vif.clk);
          pmt_tb_log::note(
              "env", $sformatf(
              "%0d-bit errors written into %s (word %0d, -1 for every word)", number, name, word));
        end
        "arm": begin
          if ($sscanf(line, "arm %s %d %d %d", name, arm_beam, arm_seq, arm_word) != 4) begin
            pmt_tb_log::error("env", $sformatf("bad line in %s: %s", path, line));
          end
          arm_ram     = name;
          arm_pending = 1'b1;
          while (arm_pending) @(posedge axil_vif.clk);
        end
        "dram_stall": begin
          void'($sscanf(line, "dram_stall %d", number));
          dram_stall_percent = number;
          dram_stall_pending = 1'b1;
          while (dram_stall_pending) @(posedge axil_vif.clk);
          pmt_tb_log::note("env", $sformatf("LPDDR5 model stalls %0d %% of cycles", number));
        end
        "dram_stray": begin
          if ($sscanf(
                  line, "dram_stray %s %d", name, number
              ) != 2 || (name != "R" && name != "B")) begin
            pmt_tb_log::error("env", $sformatf("bad line in %s: %s", path, line));
          end
          dram_stray_write   = name == "B";
          dram_stray_id      = number;
          dram_stray_pending = 1'b1;
          while (dram_stray_pending) @(posedge axil_vif.clk);
          pmt_tb_log::note("env", $sformatf(
                           "LPDDR5 model sends a stray %s beat on ID %0d", name, number));
        end
        "wait": begin
          void'($sscanf(line, "wait %d", number));
          repeat (number) @(posedge axil_vif.clk);
        end
        "resume": begin
          software.enabled = 1'b1;
          mac.hold         = 1'b0;
          pmt_tb_log::note("env", "stream resumed");
        end
        "write_resp": begin
          logic [31:0] strobe;
          if ($sscanf(line, "write_resp %h %h %d", address, data, number) != 3) begin
            pmt_tb_log::error("env", $sformatf("bad line in %s: %s", path, line));
          end
          if ($sscanf(line, "write_resp %h %h %d %h", address, data, number, strobe) != 4) begin
            strobe = 32'hF;
          end
          registers.write(address[15:0], data, resp, strobe[3:0]);
          if (resp !== 2'(number)) begin
            pmt_tb_log::error("env", $sformatf(
                              "write 0x%08h to 0x%04h (strobes %b) returned %b, expected %b",
                              data,
                              address[15:0],
                              strobe[3:0],
                              resp,
                              2'(number)
                              ));
          end else begin
            pmt_tb_log::note("env", $sformatf(
                             "write to 0x%04h returned %b as expected", address[15:0], resp));
          end
        end
        "log_drain": begin
          int unsigned waited = 0;
          void'($sscanf(line, "log_drain %d", number));
          while (waited < number) begin
            software.drain_log();
            repeat (200) @(posedge axil_vif.clk);
            waited += 200;
          end
          software.drain_log();
        end
        "bank_wait": begin
          logic [31:0] status;
          int unsigned waited = 0;
          void'($sscanf(line, "bank_wait %d", number));
          forever begin
            registers.read_okay(REG_COMMIT_CONTROL, value);
            registers.read_okay(REG_STATUS, status);
            if (value[0] === 1'b0 && status[STATUS_BANK_BUSY] === 1'b0) break;
            if (waited >= number) break;
            repeat (100) @(posedge axil_vif.clk);
            waited += 100;
          end
          if (value[0] !== 1'b0 || status[STATUS_BANK_BUSY] !== 1'b0) begin
            pmt_tb_log::error("env", $sformatf(
                              "bank still busy %0d cycles after the stream stopped: COMMIT_CONTROL 0x%08h, STATUS 0x%08h",
                              waited,
                              value,
                              status
                              ));
          end else begin
            pmt_tb_log::note("env", $sformatf(
                             "commit passed and STATUS.BANK_BUSY clear after %0d cycles", waited));
          end
        end
        "commit_poll": begin
          int unsigned first;
          int unsigned passed;
          int unsigned bound;
          if ($sscanf(line, "commit_poll %h %d %d %d", data, first, passed, bound) != 4) begin
            pmt_tb_log::error("env", $sformatf("bad line in %s: %s", path, line));
          end else begin
            commit_poll(data, first, passed, bound);
          end
        end
        default: pmt_tb_log::error("env", $sformatf("unknown step in %s: %s", path, line));
      endcase
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Commit state read while the stream runs
  // ---------------------------------------------------------------------------
  // START is written before frame FIRST, the first of the committed block, has
  // been taken. The commit cannot pass before the MAC has taken frame PASSED,
  // the last beam's packet of the block's first spectrum, so a read that
  // returns after it is the earliest that may show the flip. A read issued
  // once frame BOUND has been taken must show it. COMMIT_CONTROL, STATUS and
  // IRQ_STATUS are read in turn until a round issued after frame BOUND has
  // shown the flip in all three, and the reads must change from the old state
  // to the new one exactly once, all fields together.
  localparam int unsigned STATUS_COMMIT_PENDING = 1;
  localparam int unsigned STATUS_CURRENT_BANK = 2;
  localparam int unsigned CONTROL_START = 0;
  localparam int unsigned CONTROL_NEW_EPOCH = 1;
  localparam int unsigned CONTROL_CURRENT_BANK = 2;
  localparam int unsigned IRQ_COMMIT = 4;
  localparam int unsigned CSR_COMMIT_DONE = 19;
  localparam int unsigned POLL_LIMIT = 30000;

  typedef enum {
    POLL_CONTROL,
    POLL_STATUS,
    POLL_IRQ
  } poll_register_t;

  function automatic string poll_name(poll_register_t polled);
    case (polled)
      POLL_CONTROL: return "COMMIT_CONTROL";
      POLL_STATUS:  return "STATUS";
      default:      return "IRQ_STATUS";
    endcase
  endfunction

  // Whether one read shows the flip; a read with fields on both sides is an error
  function automatic bit commit_flipped(poll_register_t polled, logic [31:0] value, logic old_bank,
                                        logic [31:0] control);
    bit old_state;
    bit new_state;

    case (polled)
      POLL_CONTROL: begin
        old_state = value[CONTROL_START] === 1'b1 && value[CONTROL_CURRENT_BANK] === old_bank;
        new_state = value[CONTROL_START] === 1'b0 && value[CONTROL_CURRENT_BANK] === !old_bank;
        if (value[CONTROL_NEW_EPOCH] !== control[CONTROL_NEW_EPOCH]) begin
          pmt_tb_log::error("commit", $sformatf(
                            "COMMIT_CONTROL reads 0x%08h, NEW_EPOCH differs from the commit", value
                            ));
        end
      end
      POLL_STATUS: begin
        old_state = value[STATUS_COMMIT_PENDING] === 1'b1 && value[STATUS_CURRENT_BANK] === old_bank;
        new_state = value[STATUS_COMMIT_PENDING] === 1'b0 &&
            value[STATUS_CURRENT_BANK] === !old_bank;
      end
      default: begin
        old_state = value[IRQ_COMMIT] === 1'b0;
        new_state = value[IRQ_COMMIT] === 1'b1;
      end
    endcase
    if (!old_state && !new_state) begin
      pmt_tb_log::error("commit", $sformatf(
                        "%s reads 0x%08h, neither the pending commit nor the flip to bank %0d",
                        poll_name(
                            polled
                        ),
                        value,
                        !old_bank
                        ));
    end
    return new_state;
  endfunction

  task automatic commit_poll(logic [31:0] control, int unsigned first, int unsigned passed,
                             int unsigned bound);
    logic           [31:0] value;
    logic           [31:0] done_before;
    logic           [31:0] done_after;
    logic           [ 1:0] resp;
    logic                  old_bank;
    poll_register_t        polled;
    int unsigned           issued;
    int unsigned           returned;
    int unsigned           reads = 0;
    int unsigned           busy_reads = 0;
    int unsigned           last_old = 0;
    int unsigned           first_new = 0;
    bit                    flipped = 1'b0;
    bit                    round_flipped;
    bit                    round_late;

    // Old bank, and IRQ_STATUS.COMMIT of the configuration commit cleared
    registers.read_okay(REG_COMMIT_CONTROL, value);
    old_bank = value[CONTROL_CURRENT_BANK];
    registers.write_okay(REG_IRQ_STATUS, 32'(1) << IRQ_COMMIT);
    read_counter(UNIT_CSR, CSR_COMMIT_DONE, 0, done_before, resp);
    registers.read_okay(REG_IRQ_STATUS, value);
    if (value[IRQ_COMMIT] !== 1'b0) begin
      pmt_tb_log::error("commit", $sformatf(
                        "IRQ_STATUS reads 0x%08h after COMMIT was cleared", value));
    end

    // START ahead of the stream
    registers.write_okay(REG_COMMIT_CONTROL, control);
    pmt_tb_log::note("commit", $sformatf(
                     "START written with %0d frames taken, bank %0d in use, block starts at frame %0d",
                     mac.frames_done,
                     old_bank,
                     first
                     ));
    if (mac.frames_done > first) begin
      pmt_tb_log::error("commit", $sformatf(
                        "START took effect after frame %0d, the first of its block", first));
    end

    // Reads until a round issued after frame BOUND shows the flip
    forever begin
      round_flipped = 1'b1;
      round_late    = mac.frames_done > bound;
      for (int index = 0; index < 3; index++) begin
        bit shows_flip;
        polled = poll_register_t'(index);
        issued = mac.frames_done;
        case (polled)
          POLL_CONTROL: registers.read_okay(REG_COMMIT_CONTROL, value);
          POLL_STATUS:  registers.read_okay(REG_STATUS, value);
          default:      registers.read_okay(REG_IRQ_STATUS, value);
        endcase
        returned = mac.frames_done;
        reads++;
        shows_flip = commit_flipped(polled, value, old_bank, control);
        round_flipped &= shows_flip;

        // Order and timing of the flip
        if (flipped && !shows_flip) begin
          pmt_tb_log::error("commit", $sformatf(
                            "%s reads 0x%08h, the pending state again after the flip was seen",
                            poll_name(
                                polled
                            ),
                            value
                            ));
        end
        if (shows_flip && !flipped) begin
          flipped   = 1'b1;
          first_new = returned;
          pmt_tb_log::note("commit", $sformatf(
                           "flip first seen in %s (0x%08h), read between frames %0d and %0d",
                           poll_name(
                               polled
                           ),
                           value,
                           issued,
                           returned
                           ));
          if (returned <= passed) begin
            pmt_tb_log::error("commit", $sformatf(
                              "flip seen before the MAC took frame %0d, which completes the block's first spectrum",
                              passed
                              ));
          end
        end
        if (!shows_flip) begin
          last_old = issued;
          if (issued > bound) begin
            pmt_tb_log::error("commit", $sformatf(
                              "%s reads 0x%08h with %0d frames taken, the flip was due by frame %0d",
                              poll_name(
                                  polled
                              ),
                              value,
                              issued,
                              bound
                              ));
          end
        end

        // BANK_BUSY guards the old bank from START to the flip
        if (polled == POLL_STATUS && !shows_flip) begin
          busy_reads++;
          if (value[STATUS_BANK_BUSY] !== 1'b1) begin
            pmt_tb_log::error("commit", $sformatf(
                              "STATUS reads 0x%08h, BANK_BUSY clear before the flip", value));
          end
        end
      end
      if (round_flipped && round_late) break;
      if (mac.done() || reads > POLL_LIMIT) begin
        pmt_tb_log::error("commit", $sformatf(
                          "polling ended after %0d reads without a round that shows the flip after frame %0d",
                          reads,
                          bound
                          ));
        break;
      end
    end

    // One commit applied and counted
    read_counter(UNIT_CSR, CSR_COMMIT_DONE, 0, done_after, resp);
    if (resp !== RESP_OKAY || done_after !== done_before + 1) begin
      pmt_tb_log::error("commit", $sformatf(
                        "COMMIT_DONE reads %0d (%b) after the flip, %0d before START",
                        done_after,
                        resp,
                        done_before
                        ));
    end
    $display(
        "commit: %0d reads, %0d with BANK_BUSY before the flip, last pending read issued at frame %0d, flip first read by frame %0d; the model passes it at frame %0d, due by %0d",
        reads, busy_reads, last_old, first_new, passed, bound);
  endtask

  task automatic wait_ready();
    logic [31:0] status;

    registers.read_okay(REG_STATUS, status);
    while (!status[STATUS_READY_BIT]) begin
      repeat (100) @(posedge axil_vif.clk);
      registers.read_okay(REG_STATUS, status);
    end
  endtask

  // Waits until frame `frame` (from 0) has had `beats` beats accepted
  task automatic wait_frame(int unsigned frame, int unsigned beats);
    while (mac.frames_done < frame || (mac.frames_done == frame && mac.frame_beats < beats)) begin
      @(posedge mac_vif.clk);
    end
  endtask

  task automatic wait_frame_start();
    while (!(mac.done() || (mac.at_frame_start() && !mac.offering))) @(posedge mac_vif.clk);
  endtask

  // Waits for the end of traffic and for the records of a phase
  task automatic finish_traffic(string phase);
    longint unsigned quiet = 0;
    int unsigned     seen = scoreboard.received_total;

    while (!mac.done()) @(posedge axil_vif.clk);
    pmt_tb_log::note(
        "env", $sformatf(
        "%s: every beat sent, %0d records still expected", phase, scoreboard.outstanding()));
    while (scoreboard.outstanding() > 0 && quiet < quiet_limit) begin
      repeat (1000) @(posedge axil_vif.clk);
      if (scoreboard.received_total != seen) begin
        seen  = scoreboard.received_total;
        quiet = 0;
      end else begin
        quiet += 1000;
      end
    end
    repeat (settle_cycles) @(posedge axil_vif.clk);

    // Every record is decided by now, so a stalled trigger stream can drain
    trigger.stalled = 1'b0;
    quiet = 0;
    while (trigger.outstanding() > 0 && quiet < quiet_limit) begin
      repeat (1000) @(posedge axil_vif.clk);
      quiet += 1000;
    end
    software.pause();
    software.drain();
    check_counters(phase);
    software.drain();
    if (pmt_tb_log::errors > 0) dump_counters();
    software.enabled = 1'b1;
    scoreboard.finish(phase, 1'b0);
    trigger.finish(phase, 1'b0);
  endtask

  // A statement of the case that the model's answer misses fails the test,
  // which still compares the design with the model
  function void check_expectations(string path);
    int    fd;
    string line;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      pmt_tb_log::error("env", $sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      pmt_tb_log::error("case", {"the model's answer misses the point of the test: ", line});
    end
    $fclose(fd);
  endfunction

  // Stage-2 busy over AXI4-Lite from frame first_frame to the last beat, and
  // the spectra dropped for want of a pool buffer
  task automatic measure_load(int unsigned first_frame);
    logic [31:0] cycles;
    logic [31:0] busy;
    logic [31:0] value;
    logic [1:0] resp;
    longint unsigned overruns = 0;
    longint unsigned no_buffer = 0;

    wait_frame(first_frame, 0);
    software.pause();
    registers.write_okay(REG_MEASURE_CONTROL, 32'h3);
    software.enabled = 1'b1;
    pmt_tb_log::note("env", $sformatf("measurement started at frame %0d", first_frame));

    while (!mac.done()) @(posedge axil_vif.clk);
    software.pause();
    registers.read_okay(REG_MEASURE_CYCLES, cycles);
    registers.read_okay(REG_MEASURE_BUSY, busy);
    for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) begin
      read_counter(UNIT_ROB, ROB_OVERRUN, beam, value, resp);
      overruns += value;
      read_counter(UNIT_NRM, NRM_NO_BUFFER, beam, value, resp);
      no_buffer += value;
    end
    software.enabled = 1'b1;
    $display("measure: stage 2 busy %0d of %0d cycles (%0.1f %%), target under 70 %%", busy,
             cycles, 100.0 * real'(busy) / real'(cycles));
    $display(
        "measure: spectra dropped for want of a buffer %0d (pmt_rob OVERRUN), slots without a buffer %0d",
        overruns, no_buffer);
    if (cycles == 0) pmt_tb_log::error("env", "the measurement counted no cycle");
    if (overruns != 0)
      pmt_tb_log::error("env", $sformatf("%0d spectra dropped at full load", overruns));
    if (real'(busy) >= 0.7 * real'(cycles)) begin
      pmt_tb_log::error("env", "stage 2 is 70 % busy or more at full load");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Counters and error log
  // ---------------------------------------------------------------------------
  function void load_counters(string path);
    int             fd;
    string          line;
    counter_value_t counter;

    expected_counters.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      pmt_tb_log::error("env", $sformatf("cannot open %s", path));
      return;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(
              line, "%d %d %d %d", counter.unit, counter.id, counter.beam, counter.value
          ) != 4) begin
        pmt_tb_log::error("env", $sformatf("bad line in %s: %s", path, line));
        continue;
      end
      expected_counters.push_back(counter);
    end
    $fclose(fd);
  endfunction

  task automatic read_counter(int unsigned unit, int unsigned id, int unsigned beam,
                              output logic [31:0] value, output logic [1:0] resp);
    registers.write_okay(REG_COUNTER_INDEX, {12'b0, 4'(unit), 3'b0, 5'(id), 8'(beam)});
    registers.read(REG_COUNTER_DATA, value, resp);
  endtask

  // Counters against the model; with report set, each difference is an error
  task automatic compare_counters(string phase, bit report, output int unsigned differing);
    logic [31:0] value;
    logic [ 1:0] resp;

    differing = 0;
    foreach (expected_counters[index]) begin
      counter_value_t counter = expected_counters[index];
      read_counter(counter.unit, counter.id, counter.beam, value, resp);
      if (resp !== RESP_OKAY || value !== counter.value) begin
        differing++;
        if (report) begin
          pmt_tb_log::error("env", $sformatf(
                            "%s: counter unit %0d id %0d beam %0d reads %0d (%b), the model %0d",
                            phase,
                            counter.unit,
                            counter.id,
                            counter.beam,
                            value,
                            resp,
                            counter.value
                            ));
        end
      end
    end
  endtask

  // Blocks without records can still be in flight, so the counters are read
  // until they settle
  task automatic check_counters(string phase);
    int unsigned            differing;
    longint unsigned        waited = 0;
    logic            [31:0] value;
    logic            [ 1:0] resp;

    forever begin
      compare_counters(phase, 1'b0, differing);
      if (differing == 0 || waited >= quiet_limit) break;
      repeat (5000) @(posedge axil_vif.clk);
      waited += 5000;
    end
    compare_counters(phase, 1'b1, differing);
    $display("%s: %0d model counters compared, %0d differ", phase, expected_counters.size(),
             differing);

    if (nonzero_unit != 0) begin
      longint unsigned total = 0;
      for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) begin
        read_counter(nonzero_unit, nonzero_id, beam, value, resp);
        if (resp !== RESP_OKAY)
          pmt_tb_log::error("env", $sformatf("%s: counter read failed", phase));
        total += longint'(value);
      end
      $display("%s: counter unit %0d id %0d counts %0d over every beam", phase, nonzero_unit,
               nonzero_id, total);
      if (total == 0) begin
        pmt_tb_log::error(
            "env", $sformatf(
            "%s: counter unit %0d id %0d never counted", phase, nonzero_unit, nonzero_id));
      end
    end

    read_counter(UNIT_ING, ING_TRUNCATED, 0, value, resp);
    $display("%s: ingest counted %0d truncated frames", phase, value);
    if (truncated_count >= 0 && truncated_max < 0 && value !== 32'(truncated_count)) begin
      pmt_tb_log::error(
          "env", $sformatf(
          "%s: ingest counted %0d truncated frames, expected %0d", phase, value, truncated_count));
    end
    if (truncated_max >= 0 && (value < 32'(truncated_count) || value > 32'(truncated_max))) begin
      pmt_tb_log::error("env", $sformatf(
                        "%s: ingest counted %0d truncated frames, expected %0d to %0d",
                        phase,
                        value,
                        truncated_count,
                        truncated_max
                        ));
    end
    truncated_seen = value;
    if (scoreboard.allow_drops) check_drop_counters(phase);
    registers.read_okay(REG_STATUS, value);
    $display("%s: STATUS reads 0x%08h", phase, value);
    if (value[0] !== scoreboard.has_required) begin
      pmt_tb_log::error(
          "env", $sformatf(
          "%s: STATUS.FATAL reads %b, expected %b", phase, value[0], scoreboard.has_required));
    end
    truncated_logged = 0;
    dump_log();
    registers.read_okay(REG_LOG_OVERFLOW, value);
    $display("%s: LOG_OVERFLOW reads %0d", phase, value);
    if (log_overflow >= 0 && value !== 32'(log_overflow)) begin
      pmt_tb_log::error("env", $sformatf(
                        "%s: LOG_OVERFLOW reads %0d, expected %0d", phase, value, log_overflow));
    end
    if (truncated_info >= 0 && truncated_max < 0 && truncated_logged != 1) begin
      pmt_tb_log::error("env", $sformatf(
                        "%s: %0d TRUNCATED log entries with info %0d, expected one",
                        phase,
                        truncated_logged,
                        truncated_info
                        ));
    end
    if (truncated_info >= 0 && truncated_max >= 0 && truncated_logged != truncated_seen) begin
      pmt_tb_log::error("env", $sformatf(
                        "%s: %0d TRUNCATED log entries with info %0d for %0d truncated frames",
                        phase,
                        truncated_logged,
                        truncated_info,
                        truncated_seen
                        ));
    end
  endtask

  // With drops allowed the model cannot know which records the ring takes, so
  // the pmt_dma counters are held to the records seen and missed per beam
  localparam int unsigned DMA_WRITTEN = 0;
  localparam int unsigned DMA_RING_FULL = 1;
  localparam int unsigned DMA_FIFO_FULL = 2;

  task automatic check_drop_counters(string phase);
    logic        [31:0] written;
    logic        [31:0] ring_full;
    logic        [31:0] fifo_full;
    logic        [ 1:0] resp;
    int unsigned        total = 0;

    foreach (scoreboard.received[beam]) begin
      int unsigned missed = scoreboard.dropped[beam] + scoreboard.expected[beam].size();
      read_counter(UNIT_DMA, DMA_WRITTEN, beam, written, resp);
      read_counter(UNIT_DMA, DMA_RING_FULL, beam, ring_full, resp);
      read_counter(UNIT_DMA, DMA_FIFO_FULL, beam, fifo_full, resp);
      $display("%s: beam %0d ring-full drops %0d, FIFO-full drops %0d, written %0d", phase, beam,
               ring_full, fifo_full, written);
      if (written !== 32'(scoreboard.received[beam]) || ring_full + fifo_full !== 32'(missed)) begin
        pmt_tb_log::error("env", $sformatf(
                          "%s: beam %0d counts %0d written and %0d dropped, the ring shows %0d and %0d",
                          phase,
                          beam,
                          written,
                          ring_full + fifo_full,
                          scoreboard.received[beam],
                          missed
                          ));
      end
      total += missed;
    end
    if (total == 0 || scoreboard.flagged_drops == 0) begin
      pmt_tb_log::error("env", $sformatf(
                        "%s: %0d records dropped, %0d records carry a drop count; the case must fill the ring",
                        phase,
                        total,
                        scoreboard.flagged_drops
                        ));
    end
  endtask

  // Every counter that is not zero, printed for diagnosis
  task automatic dump_counters();
    logic [31:0] value;
    logic [ 1:0] resp;

    registers.write_okay(REG_COUNTER_INDEX, 32'h8001_0000);
    for (int unsigned unit = 1; unit <= 11; unit++) begin
      for (int unsigned id = 0; id < 32; id++) begin
        for (int unsigned beam = 0; beam < NUM_BEAMS; beam++) begin
          registers.read(REG_COUNTER_DATA, value, resp);
          if (resp !== RESP_OKAY || value != 0) begin
            $display("counter unit %0d id %0d beam %0d: %0d%s", unit, id, beam, value,
                     resp !== RESP_OKAY ? $sformatf(" (response %b)", resp) : "");
          end
        end
      end
    end
  endtask

  task automatic dump_log();
    software.drain_log();
    foreach (software.log_entries[index]) begin
      log_entry_t entry = software.log_entries[index];
      $display("log: unit %0d code 0x%02h beam %0d info 0x%08h", entry.unit, entry.code,
               entry.beam, entry.info);
      if (entry.unit == UNIT_ING && entry.code == ING_TRUNCATED && entry.info == truncated_info) begin
        truncated_logged++;
      end
    end
    if (check_log) compare_log();
    software.log_entries.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Error log against the model
  // ---------------------------------------------------------------------------
  // Only the unit and code pairs that the model lists are compared. An exact
  // pair must match as a multiset; a subset pair may have entries missing.
  function void load_log(string path);
    int         fd;
    string      line;
    string      mode;
    log_entry_t entry;

    expected_log.delete();
    check_log = 1'b0;
    fd        = $fopen(path, "r");
    if (fd == 0) return;
    check_log            = 1'b1;
    software.collect_log = 1'b1;
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(
              line,
              "%d %d %d %h %h %s",
              entry.unit,
              entry.code,
              entry.beam,
              entry.info,
              entry.mask,
              mode
          ) != 6 || (mode != "exact" && mode != "subset")) begin
        pmt_tb_log::error("env", $sformatf("bad line in %s: %s", path, line));
        continue;
      end
      entry.subset = mode == "subset";
      expected_log.push_back(entry);
    end
    $fclose(fd);
  endfunction

  // Log entries that the model knows are never offered to the log
  function void load_log_overflow(string path);
    int fd;
    log_overflow = -1;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    if ($fscanf(fd, "%d", log_overflow) != 1) begin
      pmt_tb_log::error("env", $sformatf("bad content in %s", path));
    end
    $fclose(fd);
  endfunction

  // A case that ends in the fatal state names the first peak whose record
  // may be missing, and STATUS.FATAL must be set at the end
  function void load_required(string path);
    int fd;
    fd = $fopen(path, "r");
    scoreboard.has_required = fd != 0;
    if (fd == 0) return;
    if ($fscanf(fd, "%h", scoreboard.required_before) != 1) begin
      pmt_tb_log::error("env", $sformatf("bad content in %s", path));
    end
    $fclose(fd);
  endfunction

  function bit log_match(log_entry_t seen, log_entry_t want);
    return seen.unit == want.unit && seen.code == want.code && seen.beam == want.beam &&
        (seen.info & want.mask) == (want.info & want.mask);
  endfunction

  function void compare_log();
    log_entry_t  want         [$] = expected_log;
    int unsigned compared = 0;

    foreach (software.log_entries[index]) begin
      log_entry_t seen = software.log_entries[index];
      bit         listed = 1'b0;
      bit         found = 1'b0;
      foreach (expected_log[pair]) begin
        if (expected_log[pair].unit == seen.unit && expected_log[pair].code == seen.code)
          listed = 1'b1;
      end
      if (!listed) continue;
      compared++;
      foreach (want[position]) begin
        if (log_match(seen, want[position])) begin
          want.delete(position);
          found = 1'b1;
          break;
        end
      end
      if (!found) begin
        pmt_tb_log::error("env", $sformatf(
                          "log entry unit %0d code 0x%02h beam %0d info 0x%08h is not expected by the model",
                          seen.unit,
                          seen.code,
                          seen.beam,
                          seen.info
                          ));
      end
    end
    foreach (want[position]) begin
      if (!want[position].subset) begin
        pmt_tb_log::error("env", $sformatf(
                          "missing log entry unit %0d code 0x%02h beam %0d info 0x%08h (mask 0x%08h)",
                          want[position].unit,
                          want[position].code,
                          want[position].beam,
                          want[position].info,
                          want[position].mask
                          ));
      end
    end
    $display("log: %0d entries of the listed kinds compared with %0d expected", compared,
             expected_log.size());
  endfunction

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  function void report();
    $display(
        "mac: %0d beats accepted, %0d frames, %0d cut by a MAC reset, %0d accepted in the core reset",
        mac.beats_accepted, mac.frames_done, mac.frames_cut, mac_monitor.beats_in_core_reset);
    $display("mac: longest wait for TREADY after a reset %0d mac_clk cycles",
             mac_monitor.longest_release);
    $display("host: %0d bursts, at most %0d outstanding", host.bursts_done, host.most_outstanding);
    $display("software: %0d polls, %0d interrupts, %0d records read, largest backlog %0d",
             software.polls, software.interrupts, software.records_read, software.largest_backlog);
    $display("registers: %0d writes, %0d reads, %0d ended by reset", registers.writes,
             registers.reads, registers.aborted);
  endfunction
endclass
