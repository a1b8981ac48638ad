// =============================================================================
// pmt_mem_axi.sv : AXI4 channel arbitration and response routing
// =============================================================================

// Occupancy outputs of the FIFOs that need none are left open
/* verilator lint_off PINCONNECTEMPTY */

module pmt_mem_axi
  import pmt_pkg::*;
  import pmt_mem_pkg::*;
(
    input logic clk,
    input logic reset,
    input logic fatal,

    // DRAM AXI4 manager
    output logic [    DRAM_ID_W-1:0] m_axi_dram_awid,
    output logic [  DRAM_ADDR_W-1:0] m_axi_dram_awaddr,
    output logic [              7:0] m_axi_dram_awlen,
    output logic [              2:0] m_axi_dram_awsize,
    output logic [              1:0] m_axi_dram_awburst,
    output logic                     m_axi_dram_awvalid,
    input  logic                     m_axi_dram_awready,
    output logic [  DRAM_DATA_W-1:0] m_axi_dram_wdata,
    output logic [DRAM_DATA_W/8-1:0] m_axi_dram_wstrb,
    output logic                     m_axi_dram_wlast,
    output logic                     m_axi_dram_wvalid,
    input  logic                     m_axi_dram_wready,
    input  logic [    DRAM_ID_W-1:0] m_axi_dram_bid,
    input  logic                     m_axi_dram_bvalid,
    output logic                     m_axi_dram_bready,
    output logic [    DRAM_ID_W-1:0] m_axi_dram_arid,
    output logic [  DRAM_ADDR_W-1:0] m_axi_dram_araddr,
    output logic [              7:0] m_axi_dram_arlen,
    output logic [              2:0] m_axi_dram_arsize,
    output logic [              1:0] m_axi_dram_arburst,
    output logic                     m_axi_dram_arvalid,
    input  logic                     m_axi_dram_arready,
    input  logic [    DRAM_ID_W-1:0] m_axi_dram_rid,
    input  logic [  DRAM_DATA_W-1:0] m_axi_dram_rdata,
    input  logic [              1:0] m_axi_dram_rresp,
    input  logic                     m_axi_dram_rlast,
    input  logic                     m_axi_dram_rvalid,
    output logic                     m_axi_dram_rready,

    // Read addresses of the two read ports
    input  logic                   tile_ar_valid,
    output logic                   tile_ar_take,
    input  logic [DRAM_ADDR_W-1:0] tile_ar_address,
    input  logic [            7:0] tile_ar_len,
    input  logic                   window_ar_valid,
    output logic                   window_ar_take,
    input  logic [DRAM_ADDR_W-1:0] window_ar_address,
    input  logic [            7:0] window_ar_len,

    // Read data stage, shared by the read ports
    output logic                   r_stage_valid,
    output logic [  DRAM_ID_W-1:0] r_stage_id,
    output logic [DRAM_DATA_W-1:0] r_stage_data,
    output logic [            1:0] r_stage_resp,
    output logic                   r_stage_last,
    input  logic                   tile_r_ready,
    input  logic                   window_r_ready,

    // Writers: input ring in index 0, subband ring in index 1
    input  logic                   burst_valid   [2],
    output logic                   burst_grant   [2],
    input  logic [DRAM_ADDR_W-1:0] burst_address [2],
    input  logic [            7:0] burst_len     [2],
    input  logic                   writer_w_valid[2],
    output logic                   writer_w_ready[2],
    input  logic [DRAM_DATA_W-1:0] writer_w_data [2],
    input  logic                   writer_w_last [2],
    output logic                   writer_b_valid[2],
    input  logic                   writer_b_ready[2],

    // Configuration error to log, and the events of this part
    input  logic              config_pending,
    input  logic       [31:0] config_info,
    output logic              config_taken,
    output logic              event_valid,
    input  logic              event_ready,
    output mem_event_t        event_data
);

  logic       r_stage_pop;
  logic       r_unexpected;
  logic       top_event_push_config;
  logic       top_event_in_ready;
  logic       top_event_push;
  mem_event_t top_event;

  assign config_taken = top_event_push_config;

  // ---------------------------------------------------------------------------
  // Read address channel
  // ---------------------------------------------------------------------------
  logic ar_load;
  logic ar_pick_window;
  logic ar_last_window;

  assign ar_load        = (!m_axi_dram_arvalid || m_axi_dram_arready) &&
                          (tile_ar_valid || window_ar_valid);
  assign ar_pick_window = window_ar_valid && (!tile_ar_valid || !ar_last_window);
  assign tile_ar_take = ar_load && !ar_pick_window;
  assign window_ar_take = ar_load && ar_pick_window;

  assign m_axi_dram_arsize = AXI_SIZE_BEAT;
  assign m_axi_dram_arburst = AXI_BURST_INCR;

  always_ff @(posedge clk) begin
    if (reset) begin
      m_axi_dram_arvalid <= 1'b0;
      ar_last_window     <= 1'b0;
    end else begin
      if (ar_load) begin
        m_axi_dram_arvalid <= 1'b1;
        ar_last_window     <= ar_pick_window;
      end else if (m_axi_dram_arready) begin
        m_axi_dram_arvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      m_axi_dram_arid   <= ar_pick_window ? AXI_ID_WINDOW : AXI_ID_TILE;
      m_axi_dram_araddr <= ar_pick_window ? window_ar_address : tile_ar_address;
      m_axi_dram_arlen  <= ar_pick_window ? window_ar_len : tile_ar_len;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data channel
  // ---------------------------------------------------------------------------

  assign r_unexpected = r_stage_valid && r_stage_id != AXI_ID_TILE && r_stage_id != AXI_ID_WINDOW;
  assign r_stage_pop  = r_stage_valid &&
                        ((r_stage_id == AXI_ID_TILE && tile_r_ready) ||
                         (r_stage_id == AXI_ID_WINDOW && window_r_ready) ||
                         (r_unexpected && top_event_in_ready && !top_event_push_config));
  assign m_axi_dram_rready = !reset && (!r_stage_valid || r_stage_pop);

  always_ff @(posedge clk) begin
    if (reset) begin
      r_stage_valid <= 1'b0;
    end else if (m_axi_dram_rready) begin
      r_stage_valid <= m_axi_dram_rvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_dram_rready && m_axi_dram_rvalid) begin
      r_stage_id   <= m_axi_dram_rid;
      r_stage_data <= m_axi_dram_rdata;
      r_stage_resp <= m_axi_dram_rresp;
      r_stage_last <= m_axi_dram_rlast;
    end
  end

  // ---------------------------------------------------------------------------
  // Write address and data channels
  // ---------------------------------------------------------------------------
  logic w_active;
  logic w_owner;
  logic w_finish;
  logic aw_start;
  logic aw_pick_series;
  logic aw_last_series;

  // A burst is granted in the cycle of the last W beat before it, so the W
  // beats of successive bursts follow back to back
  assign w_finish = m_axi_dram_wvalid && m_axi_dram_wready && m_axi_dram_wlast;

  assign aw_start       = (!m_axi_dram_awvalid || m_axi_dram_awready) &&
                          (!w_active || w_finish) && !fatal &&
                          (burst_valid[0] || burst_valid[1]);
  assign aw_pick_series = burst_valid[1] && (!burst_valid[0] || !aw_last_series);
  assign burst_grant[0] = aw_start && !aw_pick_series;
  assign burst_grant[1] = aw_start && aw_pick_series;

  assign m_axi_dram_awsize = AXI_SIZE_BEAT;
  assign m_axi_dram_awburst = AXI_BURST_INCR;
  assign m_axi_dram_wstrb = '1;
  assign m_axi_dram_wvalid = w_active && writer_w_valid[w_owner];
  assign m_axi_dram_wdata = writer_w_data[w_owner];
  assign m_axi_dram_wlast = writer_w_last[w_owner];
  assign writer_w_ready[0] = w_active && !w_owner && m_axi_dram_wready;
  assign writer_w_ready[1] = w_active && w_owner && m_axi_dram_wready;

  always_ff @(posedge clk) begin
    if (reset) begin
      m_axi_dram_awvalid <= 1'b0;
      w_active           <= 1'b0;
      w_owner            <= 1'b0;
      aw_last_series     <= 1'b0;
    end else begin
      if (aw_start) begin
        m_axi_dram_awvalid <= 1'b1;
        w_active           <= 1'b1;
        w_owner            <= aw_pick_series;
        aw_last_series     <= aw_pick_series;
      end else begin
        if (m_axi_dram_awready) begin
          m_axi_dram_awvalid <= 1'b0;
        end
        if (w_finish) begin
          w_active <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_start) begin
      m_axi_dram_awid   <= aw_pick_series ? AXI_ID_SERIES : AXI_ID_INPUT;
      m_axi_dram_awaddr <= aw_pick_series ? burst_address[1] : burst_address[0];
      m_axi_dram_awlen  <= aw_pick_series ? burst_len[1] : burst_len[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Write response channel
  // ---------------------------------------------------------------------------
  logic b_unexpected;

  assign writer_b_valid[0] = m_axi_dram_bvalid && m_axi_dram_bid == AXI_ID_INPUT;
  assign writer_b_valid[1] = m_axi_dram_bvalid && m_axi_dram_bid == AXI_ID_SERIES;
  assign b_unexpected      = m_axi_dram_bvalid && m_axi_dram_bid != AXI_ID_INPUT &&
                             m_axi_dram_bid != AXI_ID_SERIES;

  always_comb begin
    if (reset) begin
      m_axi_dram_bready = 1'b0;
    end else if (m_axi_dram_bid == AXI_ID_INPUT) begin
      m_axi_dram_bready = writer_b_ready[0];
    end else if (m_axi_dram_bid == AXI_ID_SERIES) begin
      m_axi_dram_bready = writer_b_ready[1];
    end else begin
      m_axi_dram_bready = top_event_in_ready && !top_event_push_config && !r_unexpected;
    end
  end

  // ---------------------------------------------------------------------------
  // Events of the top: configuration and unexpected IDs
  // ---------------------------------------------------------------------------

  assign top_event_push_config = config_pending && top_event_in_ready;

  always_comb begin
    top_event_push = 1'b0;
    top_event = make_event(1'b1, 1'b1, MEM_CONFIG_ERROR, '0, config_info);
    if (top_event_push_config) begin
      top_event_push = 1'b1;
    end else if (r_unexpected && r_stage_pop) begin
      top_event_push = 1'b1;
      top_event      = make_event(1'b1, 1'b1, MEM_UNEXPECTED_RESPONSE, '0, {30'd0, r_stage_id});
    end else if (b_unexpected && m_axi_dram_bready) begin
      top_event_push = 1'b1;
      top_event =
          make_event(1'b1, 1'b1, MEM_UNEXPECTED_RESPONSE, '0, {29'd0, 1'b1, m_axi_dram_bid});
    end
  end

  pmt_sync_fifo #(
      .WIDTH($bits(mem_event_t)),
      .DEPTH(2)
  ) u_top_events (
      .clk      (clk),
      .reset    (reset),
      .in_valid (top_event_push),
      .in_ready (top_event_in_ready),
      .in_data  (top_event),
      .out_valid(event_valid),
      .out_ready(event_ready),
      .out_data (event_data),
      // Room is checked by in_ready
      .count    ()
  );

endmodule
