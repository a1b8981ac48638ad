// =============================================================================
// pmt_tb_mac_driver.svh : replays a MAC beat file on the stream
// =============================================================================

class pmt_tb_mac_driver;
  virtual pmt_tb_mac_if vif;

  mac_beat_t            beats          [$];
  int unsigned          position;
  int unsigned          wait_cycles;
  bit                   offering;
  bit                   in_reset;

  // Stop at the next frame start while set
  bit                   hold;

  // Progress, read by the test
  int unsigned          frames_done;
  int unsigned          frame_beats;
  int unsigned          frames_cut;
  longint unsigned      beats_accepted;

  int unsigned          gap_percent;
  int unsigned          gap_max;

  function new(virtual pmt_tb_mac_if vif);
    this.vif = vif;
  endfunction

  // ---------------------------------------------------------------------------
  // Beat file
  // ---------------------------------------------------------------------------
  function int unsigned load(string path);
    int                 fd;
    int                 fields;
    string              line;
    mac_beat_t          beat;
    int unsigned        idle;
    logic        [63:0] tdata;
    logic        [ 7:0] tkeep;
    logic        [31:0] tlast;
    logic        [31:0] tuser;

    beats.delete();
    position    = 0;
    wait_cycles = 0;
    frames_done = 0;
    frame_beats = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      pmt_tb_log::error("mac driver", $sformatf("cannot open %s", path));
      return 0;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      fields = $sscanf(line, "%d %h %h %h %h", idle, tdata, tkeep, tlast, tuser);
      if (fields != 5) begin
        pmt_tb_log::error("mac driver", $sformatf("bad line in %s: %s", path, line));
        continue;
      end
      beat.idle  = idle;
      beat.tdata = tdata;
      beat.tkeep = tkeep;
      beat.tlast = tlast[0];
      beat.tuser = tuser[0];
      beats.push_back(beat);
    end
    $fclose(fd);
    if (beats.size() > 0) wait_cycles = beats[0].idle;
    return beats.size();
  endfunction

  function bit done();
    return position >= beats.size();
  endfunction

  function bit at_frame_start();
    return position == 0 || (position < beats.size() && beats[position-1].tlast);
  endfunction

  // ---------------------------------------------------------------------------
  // Stream
  // ---------------------------------------------------------------------------
  function void drive_idle();
    vif.tvalid <= 1'b0;
    vif.tdata  <= 'x;
    vif.tkeep  <= 'x;
    vif.tlast  <= 1'bx;
    vif.tuser  <= 'x;
  endfunction

  function void drive_beat();
    vif.tvalid <= 1'b1;
    vif.tdata  <= beats[position].tdata;
    vif.tkeep  <= beats[position].tkeep;
    vif.tlast  <= beats[position].tlast;
    vif.tuser  <= beats[position].tuser;
    offering = 1'b1;
  endfunction

  function int unsigned extra_gap();
    if ($urandom_range(99, 0) < gap_percent) return $urandom_range(gap_max, 1);
    return 0;
  endfunction

  // One step per mac_clk edge, on the values sampled at that edge
  function void step();
    bit accepted = 1'b0;
    if (offering && !in_reset && vif.reset_n && vif.tvalid && vif.tready) begin
      accepted = 1'b1;
      beats_accepted++;
      frame_beats++;
      if (beats[position].tlast) begin
        frames_done++;
        frame_beats = 0;
      end
      position++;
      offering = 1'b0;
      if (!done()) wait_cycles = beats[position].idle + extra_gap();
    end

    if (offering || in_reset || done()) begin
      if (!offering) drive_idle();
      return;
    end
    if (wait_cycles > 0 && !accepted) wait_cycles--;
    if (wait_cycles == 0 && !(hold && at_frame_start())) drive_beat();
    else drive_idle();
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  // ---------------------------------------------------------------------------
  // MAC reset
  // ---------------------------------------------------------------------------
  // The MAC shares the stream reset, so TVALID falls with it and the frame in
  // progress is abandoned. Called in the timestep in which mac_reset_n falls.
  function void reset_begin();
    in_reset = 1'b1;
    offering = 1'b0;
    drive_idle();
    if (!at_frame_start()) begin
      while (!done() && !beats[position].tlast) position++;
      if (!done()) position++;
      frames_cut++;
      frames_done++;
      frame_beats = 0;
    end
    wait_cycles = 0;
  endfunction

  // Called in the timestep in which mac_reset_n rises: the next beat is
  // offered in the first cycle after the reset.
  function void reset_end();
    in_reset = 1'b0;
    if (!done()) drive_beat();
  endfunction
endclass
