# =============================================================================
# constraints.sdc : clocks and port delays of pmt_top (times in ps)
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
set core_period 2500.0
set mac_period  2560.0

create_clock -name core_clk -period $core_period [get_ports clk]
create_clock -name mac_clk  -period $mac_period  [get_ports mac_clk]

# -----------------------------------------------------------------------------
# Clock domain crossings
# -----------------------------------------------------------------------------
# Every crossing goes through pmt_sync_bit or the Gray-coded
# pointers of pmt_async_fifo. Those paths are held to one core clock period, so
# that a pointer word settles before it is sampled, and hold is not checked
# between the two unrelated clocks.
set_max_delay $core_period -from [get_clocks mac_clk] -to [get_clocks core_clk]
set_max_delay $core_period -from [get_clocks core_clk] -to [get_clocks mac_clk]
set_false_path -hold -from [get_clocks mac_clk] -to [get_clocks core_clk]
set_false_path -hold -from [get_clocks core_clk] -to [get_clocks mac_clk]

# -----------------------------------------------------------------------------
# Port groups
# -----------------------------------------------------------------------------
set mac_inputs [get_ports {mac_reset_n s_axis_mac_tvalid s_axis_mac_tdata* s_axis_mac_tkeep* s_axis_mac_tlast s_axis_mac_tuser*}]
set mac_outputs [get_ports {s_axis_mac_tready}]

set core_inputs [get_ports {
  reset_n
  m_axi_dram_awready m_axi_dram_wready
  m_axi_dram_bid* m_axi_dram_bresp* m_axi_dram_bvalid
  m_axi_dram_arready
  m_axi_dram_rid* m_axi_dram_rdata* m_axi_dram_rresp* m_axi_dram_rlast m_axi_dram_rvalid
  m_axi_host_awready m_axi_host_wready m_axi_host_bresp* m_axi_host_bvalid
  m_axis_trigger_tready
  s_axil_awaddr* s_axil_awvalid s_axil_wdata* s_axil_wstrb* s_axil_wvalid s_axil_bready
  s_axil_araddr* s_axil_arvalid s_axil_rready
}]

set core_outputs [get_ports {
  m_axi_dram_awid* m_axi_dram_awaddr* m_axi_dram_awlen* m_axi_dram_awsize* m_axi_dram_awburst*
  m_axi_dram_awvalid
  m_axi_dram_wdata* m_axi_dram_wstrb* m_axi_dram_wlast m_axi_dram_wvalid m_axi_dram_bready
  m_axi_dram_arid* m_axi_dram_araddr* m_axi_dram_arlen* m_axi_dram_arsize* m_axi_dram_arburst*
  m_axi_dram_arvalid m_axi_dram_rready
  m_axi_host_awaddr* m_axi_host_awlen* m_axi_host_awsize* m_axi_host_awburst* m_axi_host_awvalid
  m_axi_host_wdata* m_axi_host_wstrb* m_axi_host_wlast m_axi_host_wvalid m_axi_host_bready
  m_axis_trigger_tvalid m_axis_trigger_tdata* m_axis_trigger_tlast
  s_axil_awready s_axil_wready s_axil_bresp* s_axil_bvalid
  s_axil_arready s_axil_rdata* s_axil_rresp* s_axil_rvalid
  irq
}]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# External logic is budgeted 30 % of the period on either side of the ports.
# The minimum delays model an external hold window of 5 % of the period.
set io_max 0.30
set io_min 0.05

set_input_delay  -max [expr {$core_period * $io_max}] -clock core_clk $core_inputs
set_input_delay  -min [expr {$core_period * $io_min}] -clock core_clk $core_inputs
set_output_delay -max [expr {$core_period * $io_max}] -clock core_clk $core_outputs
set_output_delay -min [expr {-$core_period * $io_min}] -clock core_clk $core_outputs

set_input_delay  -max [expr {$mac_period * $io_max}] -clock mac_clk $mac_inputs
set_input_delay  -min [expr {$mac_period * $io_min}] -clock mac_clk $mac_inputs
set_output_delay -max [expr {$mac_period * $io_max}] -clock mac_clk $mac_outputs
set_output_delay -min [expr {-$mac_period * $io_min}] -clock mac_clk $mac_outputs
