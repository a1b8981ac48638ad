// =============================================================================
// pmt_tb_mac_monitor.svh : MAC stream handshakes and TREADY across resets
// =============================================================================

class pmt_tb_mac_monitor;
  virtual pmt_tb_mac_if vif;

  // mac_clk edges after the core reset rises in which TREADY may still be high,
  // because the request crosses a synchronizer
  int unsigned          core_reset_grace     = 6;
  // Longest wait for TREADY after a reset ends
  int unsigned          release_limit        = 64;

  int unsigned          mac_reset_edges;
  int unsigned          core_reset_edges;
  int unsigned          since_release;
  bit                   waiting_release;
  bit                   mac_reset_seen;

  longint unsigned      handshakes;
  int unsigned          beats_in_core_reset;
  int unsigned          ready_violations;
  int unsigned          longest_release;

  function new(virtual pmt_tb_mac_if vif);
    this.vif = vif;
  endfunction

  function void step();
    bit handshake = vif.tvalid === 1'b1 && vif.tready === 1'b1;

    // MAC reset: TREADY low from the first cycle of reset
    if (vif.reset_n !== 1'b1) begin
      mac_reset_edges++;
      mac_reset_seen = 1'b1;
      if (vif.tready !== 1'b0 && mac_reset_edges > 1) begin
        ready_violations++;
        pmt_tb_log::error("mac monitor", $sformatf(
                          "s_axis_mac_tready is %b in mac_clk cycle %0d of the MAC reset",
                          vif.tready,
                          mac_reset_edges
                          ));
      end
    end else begin
      mac_reset_edges = 0;
    end

    // Core reset: TREADY low after the synchronizer delay
    if (vif.core_reset_n !== 1'b1) begin
      core_reset_edges++;
      if (handshake && vif.reset_n === 1'b1) begin
        beats_in_core_reset++;
        if (core_reset_edges > core_reset_grace) begin
          ready_violations++;
          pmt_tb_log::error("mac monitor", $sformatf(
                            "beat accepted in mac_clk cycle %0d of the core reset", core_reset_edges
                            ));
        end
      end
    end else begin
      core_reset_edges = 0;
    end

    // Time from the end of a reset to TREADY
    if (vif.reset_n !== 1'b1 || vif.core_reset_n !== 1'b1) begin
      waiting_release = 1'b1;
      since_release   = 0;
    end else if (waiting_release) begin
      since_release++;
      if (vif.tready === 1'b1) begin
        waiting_release = 1'b0;
        if (mac_reset_seen || since_release > 1) begin
          if (since_release > longest_release) longest_release = since_release;
        end
      end else if (since_release == release_limit) begin
        pmt_tb_log::error(
            "mac monitor", $sformatf(
            "s_axis_mac_tready still low %0d mac_clk cycles after reset", release_limit));
      end
    end

    if (handshake && vif.reset_n === 1'b1) handshakes++;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask
endclass
