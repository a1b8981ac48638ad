// =============================================================================
// pmt_tb_knobs.svh : random stall and delay settings of one run
// =============================================================================

class pmt_tb_knobs;
  // Backpressure level chosen by the test before randomize: 0 light, 1 heavy
  int unsigned heavy;

  rand int unsigned mac_gap_percent;
  rand int unsigned mac_gap_max;
  rand int unsigned host_aw_stall_percent;
  rand int unsigned host_w_stall_percent;
  rand int unsigned host_b_delay_max;
  rand int unsigned axil_delay_max;
  rand int unsigned poll_min;
  rand int unsigned poll_max;
  rand int unsigned consume_batch_max;
  rand int unsigned trigger_ready_percent;

  constraint c_mac {
    mac_gap_percent inside {[2 : 10]};
    mac_gap_max inside {[1 : 4]};
  }

  constraint c_host {
    if (heavy != 0) {
      host_aw_stall_percent inside {[40 : 75]};
      host_w_stall_percent inside {[40 : 75]};
      host_b_delay_max inside {[16 : 64]};
    } else {
      host_aw_stall_percent inside {[0 : 25]};
      host_w_stall_percent inside {[0 : 25]};
      host_b_delay_max inside {[0 : 8]};
    }
  }

  constraint c_software {
    axil_delay_max inside {[0 : 4]};
    poll_min inside {[50 : 400]};
    poll_max inside {[500 : 3000]};
    poll_min < poll_max;
    consume_batch_max inside {[1 : 16]};
    trigger_ready_percent inside {[20 : 100]};
  }

  function void print();
    $display(
        "knobs: mac gap %0d%% up to %0d, host aw stall %0d%% w stall %0d%% b delay up to %0d, ",
        mac_gap_percent, mac_gap_max, host_aw_stall_percent, host_w_stall_percent,
        host_b_delay_max);
    $display(
        "knobs: register delay up to %0d, poll %0d..%0d cycles, consume batch up to %0d, trigger ready %0d%%",
        axil_delay_max, poll_min, poll_max, consume_batch_max, trigger_ready_percent);
  endfunction
endclass
