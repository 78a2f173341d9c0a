// ============================================================================
// hy_axi_arbiter_formal.sv : AXI arbiter limits, quotas and read routing
// ============================================================================

module hy_axi_arbiter_formal
  import hy_pkg::*;
(
    input logic i_clk,

    input logic      [AXI_CLIENTS-1:0] i_ar_valid,
    input hy_axi_a_t [AXI_CLIENTS-1:0] i_ar,
    input logic      [AXI_CLIENTS-1:0] i_aw_valid,
    input hy_axi_a_t [AXI_CLIENTS-1:0] i_aw,
    input logic      [AXI_CLIENTS-1:0] i_w_valid,
    input hy_axi_w_t [AXI_CLIENTS-1:0] i_w,

    input logic               i_axi_awready,
    input logic               i_axi_wready,
    input logic               i_axi_bvalid,
    input logic [AXI_IDW-1:0] i_axi_bid,
    input logic [        1:0] i_axi_bresp,
    input logic               i_axi_arready,
    input logic               i_axi_rvalid,
    input logic [AXI_IDW-1:0] i_axi_rid,
    input logic [ AXI_DW-1:0] i_axi_rdata,
    input logic [        1:0] i_axi_rresp,
    input logic               i_axi_rlast
);

  localparam int CNT_W = 8;

  localparam int RD_RESERVE[AXI_CLIENTS] = '{8, 16, 8};
  localparam int WR_RESERVE[AXI_CLIENTS] = '{8, 0, 8};
  localparam int RD_SHARED = AXI_MAX_RD - 8 - 16 - 8;
  localparam int WR_SHARED = AXI_MAX_WR - 8 - 0 - 8;

  localparam logic [AXI_IDW-1:0] CLIENT_ID[AXI_CLIENTS] = '{AXI_ID_LIST, AXI_ID_SCHED, AXI_ID_WB};

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Reset is held in the first clock only. A reset in mid-traffic also
  // resets the memory model, so it starts the same state again.
  logic init_r = 1'b1;
  logic i_rst_n;
  logic past_valid_r = 1'b0;

  // Set once a clock out of reset has passed
  always_ff @(posedge i_clk) begin
    init_r       <= 1'b0;
    past_valid_r <= !init_r;
  end

  assign i_rst_n = !init_r;

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic           [AXI_CLIENTS-1:0] o_ar_ready;
  logic           [AXI_CLIENTS-1:0] o_r_valid;
  hy_axi_r_t      [AXI_CLIENTS-1:0] o_r;
  logic           [AXI_CLIENTS-1:0] o_aw_ready;
  logic           [AXI_CLIENTS-1:0] o_w_ready;
  logic           [AXI_CLIENTS-1:0] o_b_valid;
  hy_axi_b_t      [AXI_CLIENTS-1:0] o_b;
  logic                             o_axi_awvalid;
  logic           [    AXI_IDW-1:0] o_axi_awid;
  logic           [     AXI_AW-1:0] o_axi_awaddr;
  logic           [            7:0] o_axi_awlen;
  logic           [            2:0] o_axi_awsize;
  logic           [            1:0] o_axi_awburst;
  logic                             o_axi_wvalid;
  logic           [     AXI_DW-1:0] o_axi_wdata;
  logic           [  AXI_STRBW-1:0] o_axi_wstrb;
  logic                             o_axi_wlast;
  logic                             o_axi_bready;
  logic                             o_axi_arvalid;
  logic           [    AXI_IDW-1:0] o_axi_arid;
  logic           [     AXI_AW-1:0] o_axi_araddr;
  logic           [            7:0] o_axi_arlen;
  logic           [            2:0] o_axi_arsize;
  logic           [            1:0] o_axi_arburst;
  logic                             o_axi_rready;
  hy_axi_events_t                   o_events;

  hy_axi_arbiter u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ar_valid   (i_ar_valid),
      .o_ar_ready   (o_ar_ready),
      .i_ar         (i_ar),
      .o_r_valid    (o_r_valid),
      .o_r          (o_r),
      .i_aw_valid   (i_aw_valid),
      .o_aw_ready   (o_aw_ready),
      .i_aw         (i_aw),
      .i_w_valid    (i_w_valid),
      .o_w_ready    (o_w_ready),
      .i_w          (i_w),
      .o_b_valid    (o_b_valid),
      .o_b          (o_b),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .o_events     (o_events)
  );

  // ==========================================================================
  // Outstanding transactions
  // ==========================================================================

  // Client counts run from the client handshake, bus counts from the bus
  // handshake, both to the last read beat or the write response
  logic [AXI_CLIENTS-1:0][CNT_W-1:0] client_rd_r = '0;
  logic [AXI_CLIENTS-1:0][CNT_W-1:0] client_wr_r = '0;
  logic [AXI_CLIENTS-1:0][CNT_W-1:0] bus_rd_r = '0;
  logic [AXI_CLIENTS-1:0][CNT_W-1:0] bus_wr_r = '0;
  logic [AXI_CLIENTS-1:0]            r_beat;
  logic [AXI_CLIENTS-1:0]            r_done;
  logic [AXI_CLIENTS-1:0]            b_done;
  logic [AXI_CLIENTS-1:0]            ar_issue;
  logic [AXI_CLIENTS-1:0]            aw_issue;

  always_comb begin
    for (int c = 0; c < AXI_CLIENTS; c++) begin
      r_beat[c]   = i_axi_rvalid && o_axi_rready && (i_axi_rid == CLIENT_ID[c]);
      r_done[c]   = r_beat[c] && i_axi_rlast;
      b_done[c]   = i_axi_bvalid && o_axi_bready && (i_axi_bid == CLIENT_ID[c]);
      ar_issue[c] = o_axi_arvalid && i_axi_arready && (o_axi_arid == CLIENT_ID[c]);
      aw_issue[c] = o_axi_awvalid && i_axi_awready && (o_axi_awid == CLIENT_ID[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      client_rd_r <= '0;
      client_wr_r <= '0;
      bus_rd_r    <= '0;
      bus_wr_r    <= '0;
    end else begin
      for (int c = 0; c < AXI_CLIENTS; c++) begin
        client_rd_r[c] <= client_rd_r[c] + CNT_W'(i_ar_valid[c] && o_ar_ready[c]) - CNT_W'(r_done[c]);
        client_wr_r[c] <= client_wr_r[c] + CNT_W'(i_aw_valid[c] && o_aw_ready[c]) - CNT_W'(b_done[c]);
        bus_rd_r[c]    <= bus_rd_r[c] + CNT_W'(ar_issue[c]) - CNT_W'(r_done[c]);
        bus_wr_r[c]    <= bus_wr_r[c] + CNT_W'(aw_issue[c]) - CNT_W'(b_done[c]);
      end
    end
  end

  // ==========================================================================
  // Memory rules
  // ==========================================================================

  // The memory answers only the IDs of the three clients, and only reads
  // and writes that are outstanding on the bus
  always_comb begin
    if (i_rst_n && i_axi_rvalid) begin
      assume ((i_axi_rid == AXI_ID_LIST) || (i_axi_rid == AXI_ID_SCHED) || (i_axi_rid == AXI_ID_WB));
      for (int c = 0; c < AXI_CLIENTS; c++) begin
        if (i_axi_rid == CLIENT_ID[c]) begin
          assume (bus_rd_r[c] != '0);
        end
      end
    end
    if (i_rst_n && i_axi_bvalid) begin
      assume ((i_axi_bid == AXI_ID_LIST) || (i_axi_bid == AXI_ID_SCHED) || (i_axi_bid == AXI_ID_WB));
      for (int c = 0; c < AXI_CLIENTS; c++) begin
        if (i_axi_bid == CLIENT_ID[c]) begin
          assume (bus_wr_r[c] != '0);
        end
      end
    end
  end

  // ==========================================================================
  // Limits and quotas
  // ==========================================================================

  logic [CNT_W+1:0] bus_rd_total;
  logic [CNT_W+1:0] bus_wr_total;
  logic [CNT_W+1:0] rd_shared_used;
  logic [CNT_W+1:0] wr_shared_used;

  always_comb begin
    bus_rd_total   = '0;
    bus_wr_total   = '0;
    rd_shared_used = '0;
    wr_shared_used = '0;
    for (int c = 0; c < AXI_CLIENTS; c++) begin
      bus_rd_total = bus_rd_total + (CNT_W + 2)'(bus_rd_r[c]);
      bus_wr_total = bus_wr_total + (CNT_W + 2)'(bus_wr_r[c]);
      if (client_rd_r[c] > CNT_W'(RD_RESERVE[c])) begin
        rd_shared_used = rd_shared_used + (CNT_W + 2)'(client_rd_r[c] - CNT_W'(RD_RESERVE[c]));
      end
      if (client_wr_r[c] > CNT_W'(WR_RESERVE[c])) begin
        wr_shared_used = wr_shared_used + (CNT_W + 2)'(client_wr_r[c] - CNT_W'(WR_RESERVE[c]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      // Bus limits of the specification
      assert (bus_rd_total <= (CNT_W + 2)'(AXI_MAX_RD));
      assert (bus_wr_total <= (CNT_W + 2)'(AXI_MAX_WR));

      // Each client within its reserve plus the shared pool, and the pool
      // never overdrawn
      assert (rd_shared_used <= (CNT_W + 2)'(RD_SHARED));
      assert (wr_shared_used <= (CNT_W + 2)'(WR_SHARED));
      for (int c = 0; c < AXI_CLIENTS; c++) begin
        assert (client_rd_r[c] <= CNT_W'(RD_RESERVE[c] + RD_SHARED));
        assert (client_wr_r[c] <= CNT_W'(WR_RESERVE[c] + WR_SHARED));
        assert (bus_rd_r[c] <= client_rd_r[c]);
        assert (bus_wr_r[c] <= client_wr_r[c]);
      end
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================

  // The unit's own counts equal the client counts, and the bus counts trail
  // them by the request held in the address register
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int c = 0; c < AXI_CLIENTS; c++) begin
        assert (client_rd_r[c] == CNT_W'(u_dut.rd_count_r[c]));
        assert (client_wr_r[c] == CNT_W'(u_dut.wr_count_r[c]));
        assert (bus_rd_r[c] + CNT_W'(u_dut.ar_valid_r && (u_dut.ar_id_r == CLIENT_ID[c]))
                == client_rd_r[c]);
        assert (bus_wr_r[c] + CNT_W'(u_dut.aw_valid_r && (u_dut.aw_client_r == 2'(c)))
                == client_wr_r[c]);
      end
      if (u_dut.ar_valid_r) begin
        assert ((u_dut.ar_id_r == AXI_ID_LIST) || (u_dut.ar_id_r == AXI_ID_SCHED)
                || (u_dut.ar_id_r == AXI_ID_WB));
      end
      if (u_dut.aw_valid_r) begin
        assert (u_dut.aw_client_r < 2'(AXI_CLIENTS));
      end
      if (past_valid_r) begin
        assert (u_dut.ready_r);
      end
    end
  end

  // ==========================================================================
  // Read data space
  // ==========================================================================

  // RREADY never drops once out of reset, and every beat goes on the next
  // clock to the one client that issued the read, so the data lands in
  // space that client reserved before it raised its request
  logic [AXI_CLIENTS-1:0] r_beat_r = '0;
  logic [AXI_CLIENTS-1:0] r_open_r = '0;

  always_ff @(posedge i_clk) begin
    r_beat_r <= i_rst_n ? r_beat : '0;
    for (int c = 0; c < AXI_CLIENTS; c++) begin
      r_open_r[c] <= (client_rd_r[c] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && past_valid_r && !init_r) begin
      if (i_axi_rvalid) begin
        assert (o_axi_rready);
      end
      assert (o_r_valid == r_beat_r);
      for (int c = 0; c < AXI_CLIENTS; c++) begin
        if (o_r_valid[c]) begin
          assert (r_open_r[c]);
        end
      end
    end
  end

endmodule
