// =============================================================================
// pmt_tb_trigger_monitor.svh : trigger stream, idle in this release
// =============================================================================

class pmt_tb_trigger_monitor;
  virtual pmt_tb_trigger_if vif;

  int unsigned              ready_percent;
  longint unsigned          beats;
  bit                       reported;

  function new(virtual pmt_tb_trigger_if vif);
    this.vif = vif;
  endfunction

  // The coincidence unit is not built, so no trigger message may leave
  function void step();
    if (vif.tvalid !== 1'b0 && vif.reset_n === 1'b1) begin
      if (vif.tready === 1'b1) beats++;
      if (!reported) begin
        reported = 1'b1;
        pmt_tb_log::error("trigger monitor", $sformatf(
                          "m_axis_trigger_tvalid is %b, the trigger port must stay idle (data 0x%h)",
                          vif.tvalid,
                          vif.tdata
                          ));
      end
    end
    vif.tready <= $urandom_range(99, 0) < ready_percent;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask
endclass
