// ============================================================================
// hy_axi_arbiter_formal.sv : AXI arbiter limits, reserves and read routing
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
  localparam int WAIT_W = 3;

  localparam int RD_RESERVE[AXI_CLIENTS] = '{8, 16, 8};
  localparam int WR_RESERVE[AXI_CLIENTS] = '{8, 0, 8};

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
  // Limits
  // ==========================================================================

  logic [CNT_W+1:0] bus_rd_total;
  logic [CNT_W+1:0] bus_wr_total;
  logic [CNT_W+1:0] client_rd_total;
  logic [CNT_W+1:0] client_wr_total;

  always_comb begin
    bus_rd_total    = '0;
    bus_wr_total    = '0;
    client_rd_total = '0;
    client_wr_total = '0;
    for (int c = 0; c < AXI_CLIENTS; c++) begin
      bus_rd_total    = bus_rd_total + (CNT_W + 2)'(bus_rd_r[c]);
      bus_wr_total    = bus_wr_total + (CNT_W + 2)'(bus_wr_r[c]);
      client_rd_total = client_rd_total + (CNT_W + 2)'(client_rd_r[c]);
      client_wr_total = client_wr_total + (CNT_W + 2)'(client_wr_r[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (bus_rd_total <= (CNT_W + 2)'(AXI_MAX_RD));
      assert (bus_wr_total <= (CNT_W + 2)'(AXI_MAX_WR));
      assert (client_rd_total <= (CNT_W + 2)'(AXI_MAX_RD));
      assert (client_wr_total <= (CNT_W + 2)'(AXI_MAX_WR));
      for (int c = 0; c < AXI_CLIENTS; c++) begin
        assert (bus_rd_r[c] <= client_rd_r[c]);
        assert (bus_wr_r[c] <= client_wr_r[c]);
      end
    end
  end

  // ==========================================================================
  // Reserves
  // ==========================================================================

  // A client is owed credits while it requests below its reserve. An open
  // clock is one in which it is owed, the master has a credit free and the
  // address register can load.
  logic [      CNT_W+1:0]             rd_owed_total;
  logic [      CNT_W+1:0]             wr_owed_total;
  logic [AXI_CLIENTS-1:0]             rd_owed;
  logic [AXI_CLIENTS-1:0]             wr_owed;
  logic [AXI_CLIENTS-1:0]             rd_open;
  logic [AXI_CLIENTS-1:0]             wr_open;
  logic [AXI_CLIENTS-1:0]             rd_take;
  logic [AXI_CLIENTS-1:0]             wr_take;
  logic [AXI_CLIENTS-1:0][WAIT_W-1:0] rd_wait_r = '0;
  logic [AXI_CLIENTS-1:0][WAIT_W-1:0] wr_wait_r = '0;

  always_comb begin
    rd_owed_total = '0;
    wr_owed_total = '0;
    for (int c = 0; c < AXI_CLIENTS; c++) begin
      rd_take[c] = i_ar_valid[c] && o_ar_ready[c];
      wr_take[c] = i_aw_valid[c] && o_aw_ready[c];
      rd_owed[c] = i_ar_valid[c] && (client_rd_r[c] < CNT_W'(RD_RESERVE[c]));
      wr_owed[c] = i_aw_valid[c] && (client_wr_r[c] < CNT_W'(WR_RESERVE[c]));
      if (rd_owed[c]) begin
        rd_owed_total = rd_owed_total + (CNT_W + 2)'(CNT_W'(RD_RESERVE[c]) - client_rd_r[c]);
      end
      if (wr_owed[c]) begin
        wr_owed_total = wr_owed_total + (CNT_W + 2)'(CNT_W'(WR_RESERVE[c]) - client_wr_r[c]);
      end
    end
    for (int c = 0; c < AXI_CLIENTS; c++) begin
      rd_open[c] = rd_owed[c] && (client_rd_total < (CNT_W + 2)'(AXI_MAX_RD))
                && (!o_axi_arvalid || i_axi_arready);
      wr_open[c] = wr_owed[c] && (client_wr_total < (CNT_W + 2)'(AXI_MAX_WR))
                && (!o_axi_awvalid || i_axi_awready);
    end
  end

  // Open clocks lost to other clients since the request began
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < AXI_CLIENTS; c++) begin
      if (!i_rst_n || !rd_owed[c] || rd_take[c]) begin
        rd_wait_r[c] <= '0;
      end else if (rd_open[c]) begin
        rd_wait_r[c] <= rd_wait_r[c] + 1'b1;
      end
      if (!i_rst_n || !wr_owed[c] || wr_take[c]) begin
        wr_wait_r[c] <= '0;
      end else if (wr_open[c]) begin
        wr_wait_r[c] <= wr_wait_r[c] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int c = 0; c < AXI_CLIENTS; c++) begin
        // A client at or above its reserve leaves every owed credit free
        if (rd_take[c] && (client_rd_r[c] >= CNT_W'(RD_RESERVE[c]))) begin
          assert ((CNT_W + 2)'(AXI_MAX_RD) - client_rd_total > rd_owed_total);
        end
        if (wr_take[c] && (client_wr_r[c] >= CNT_W'(WR_RESERVE[c]))) begin
          assert ((CNT_W + 2)'(AXI_MAX_WR) - client_wr_total > wr_owed_total);
        end

        // An open clock always grants some client, and an owed client is
        // granted at the latest in its third open clock
        if (rd_open[c]) begin
          assert (o_ar_ready != '0);
        end
        if (wr_open[c]) begin
          assert (o_aw_ready != '0);
        end
        assert (rd_wait_r[c] < WAIT_W'(AXI_CLIENTS));
        assert (wr_wait_r[c] < WAIT_W'(AXI_CLIENTS));
      end
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================

  // One client alone fills each master limit
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (client_wr_r[2] == CNT_W'(AXI_MAX_WR));
      cover (client_wr_r[0] == CNT_W'(AXI_MAX_WR));
      cover (client_rd_r[1] == CNT_W'(AXI_MAX_RD));
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================

  function automatic logic onehot(logic [AXI_CLIENTS-1:0] bits);
    return (bits != '0) && ((bits & (bits - 1'b1)) == '0);
  endfunction

  // Clients the round-robin priority serves before client c
  function automatic int ahead(logic [AXI_CLIENTS-1:0] prio, int c);
    int distance;
    distance = 0;
    for (int i = 0; i < AXI_CLIENTS; i++) begin
      if (prio[i]) begin
        distance = (c >= i) ? c - i : c - i + AXI_CLIENTS;
      end
    end
    return distance;
  endfunction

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

      // Free credits, and priority no further from an owed client than
      // the open clocks it has left
      assert ((CNT_W + 2)'(u_dut.rd_free_r) + client_rd_total == (CNT_W + 2)'(AXI_MAX_RD));
      assert ((CNT_W + 2)'(u_dut.wr_free_r) + client_wr_total == (CNT_W + 2)'(AXI_MAX_WR));
      assert (onehot(u_dut.u_ar_arb.prio_r));
      assert (onehot(u_dut.u_aw_arb.prio_r));
      for (int c = 0; c < AXI_CLIENTS; c++) begin
        if (rd_wait_r[c] != '0) begin
          assert (int'(rd_wait_r[c]) + ahead(u_dut.u_ar_arb.prio_r, c) < AXI_CLIENTS);
        end
        if (wr_wait_r[c] != '0) begin
          assert (int'(wr_wait_r[c]) + ahead(u_dut.u_aw_arb.prio_r, c) < AXI_CLIENTS);
        end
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
