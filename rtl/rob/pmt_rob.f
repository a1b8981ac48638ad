rtl/rob/pmt_rob_pkg.sv
rtl/rob/pmt_rob_fifo.sv
rtl/rob/pmt_rob_pool.sv
rtl/rob/pmt_rob_base.sv
rtl/rob/pmt_rob_walk.sv
rtl/rob/pmt_rob_scan.sv
rtl/rob/pmt_rob_decide.sv
rtl/rob/pmt_rob_window.sv
rtl/rob/pmt_rob_emit.sv
rtl/rob/pmt_rob_owner.sv
rtl/rob/pmt_rob_events.sv
rtl/rob/pmt_rob.sv
