// ============================================================================
// hy_axi_arbiter.sv : three AXI4 clients onto one master port
// ============================================================================

module hy_axi_arbiter
  import hy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Clients
    input  logic      [AXI_CLIENTS-1:0] i_ar_valid,
    output logic      [AXI_CLIENTS-1:0] o_ar_ready,
    input  hy_axi_a_t [AXI_CLIENTS-1:0] i_ar,
    output logic      [AXI_CLIENTS-1:0] o_r_valid,
    output hy_axi_r_t [AXI_CLIENTS-1:0] o_r,
    input  logic      [AXI_CLIENTS-1:0] i_aw_valid,
    output logic      [AXI_CLIENTS-1:0] o_aw_ready,
    input  hy_axi_a_t [AXI_CLIENTS-1:0] i_aw,
    input  logic      [AXI_CLIENTS-1:0] i_w_valid,
    output logic      [AXI_CLIENTS-1:0] o_w_ready,
    input  hy_axi_w_t [AXI_CLIENTS-1:0] i_w,
    output logic      [AXI_CLIENTS-1:0] o_b_valid,
    output hy_axi_b_t [AXI_CLIENTS-1:0] o_b,

    // AXI4 master
    output logic                 o_axi_awvalid,
    input  logic                 i_axi_awready,
    output logic [  AXI_IDW-1:0] o_axi_awid,
    output logic [   AXI_AW-1:0] o_axi_awaddr,
    output logic [          7:0] o_axi_awlen,
    output logic [          2:0] o_axi_awsize,
    output logic [          1:0] o_axi_awburst,
    output logic                 o_axi_wvalid,
    input  logic                 i_axi_wready,
    output logic [   AXI_DW-1:0] o_axi_wdata,
    output logic [AXI_STRBW-1:0] o_axi_wstrb,
    output logic                 o_axi_wlast,
    input  logic                 i_axi_bvalid,
    output logic                 o_axi_bready,
    input  logic [  AXI_IDW-1:0] i_axi_bid,
    input  logic [          1:0] i_axi_bresp,
    output logic                 o_axi_arvalid,
    input  logic                 i_axi_arready,
    output logic [  AXI_IDW-1:0] o_axi_arid,
    output logic [   AXI_AW-1:0] o_axi_araddr,
    output logic [          7:0] o_axi_arlen,
    output logic [          2:0] o_axi_arsize,
    output logic [          1:0] o_axi_arburst,
    input  logic                 i_axi_rvalid,
    output logic                 o_axi_rready,
    input  logic [  AXI_IDW-1:0] i_axi_rid,
    input  logic [   AXI_DW-1:0] i_axi_rdata,
    input  logic [          1:0] i_axi_rresp,
    input  logic                 i_axi_rlast,

    output hy_axi_events_t o_events
);

  // ==========================================================================
  // Credits
  // ==========================================================================

  // A client below its reserve may take any free credit. A client at or
  // above its reserve may take one only while more credits are free than the
  // requesting clients lack of their reserves. That test is formed from
  // registered counts for every pattern of the other clients' requests, so
  // only a four-way multiplexer lies between the client valids and the grant.
  localparam int RD_CNT_W = $clog2(AXI_MAX_RD + 1);
  localparam int WR_CNT_W = $clog2(AXI_MAX_WR + 1);
  localparam int RD_HELD_W = RD_CNT_W + 2;
  localparam int WR_HELD_W = WR_CNT_W + 2;
  localparam int CLIENT_W = $clog2(AXI_CLIENTS);
  localparam int OTHERS = AXI_CLIENTS - 1;
  localparam int PATTERNS = 2 ** OTHERS;

  localparam int RD_RESERVE[AXI_CLIENTS] = '{8, 16, 8};
  localparam int WR_RESERVE[AXI_CLIENTS] = '{8, 0, 8};

  localparam logic [AXI_IDW-1:0] CLIENT_ID[AXI_CLIENTS] = '{AXI_ID_LIST, AXI_ID_SCHED, AXI_ID_WB};
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic [AXI_CLIENTS-1:0][ RD_CNT_W-1:0] rd_count_r;
  logic [AXI_CLIENTS-1:0][ WR_CNT_W-1:0] wr_count_r;
  logic [   RD_CNT_W-1:0]                rd_free_r;
  logic [   WR_CNT_W-1:0]                wr_free_r;
  logic [AXI_CLIENTS-1:0]                rd_in_reserve;
  logic [AXI_CLIENTS-1:0]                wr_in_reserve;
  logic [AXI_CLIENTS-1:0][RD_HELD_W-1:0] rd_lack;
  logic [AXI_CLIENTS-1:0][WR_HELD_W-1:0] wr_lack;
  logic [AXI_CLIENTS-1:0][ PATTERNS-1:0] rd_spare;
  logic [AXI_CLIENTS-1:0][ PATTERNS-1:0] wr_spare;
  logic [AXI_CLIENTS-1:0]                rd_allowed;
  logic [AXI_CLIENTS-1:0]                wr_allowed;

  // Client of the other position o as seen from client c
  function automatic int other(int c, int o);
    return (o < c) ? o : o + 1;
  endfunction

  function automatic logic [OTHERS-1:0] others(logic [AXI_CLIENTS-1:0] valid, int c);
    logic [OTHERS-1:0] bits;
    for (int o = 0; o < OTHERS; o++) begin
      bits[o] = valid[other(c, o)];
    end
    return bits;
  endfunction

  // Credits each client lacks of its reserve
  always_comb begin
    for (int c = 0; c < AXI_CLIENTS; c++) begin
      rd_in_reserve[c] = rd_count_r[c] < RD_CNT_W'(RD_RESERVE[c]);
      wr_in_reserve[c] = wr_count_r[c] < WR_CNT_W'(WR_RESERVE[c]);
      rd_lack[c] = rd_in_reserve[c] ? RD_HELD_W'(RD_RESERVE[c]) - RD_HELD_W'(rd_count_r[c]) : '0;
      wr_lack[c] = wr_in_reserve[c] ? WR_HELD_W'(WR_RESERVE[c]) - WR_HELD_W'(wr_count_r[c]) : '0;
    end
  end

  // Spare credits for a borrower beyond the reserves held back for the
  // other clients, per request pattern of those clients
  always_comb begin
    for (int c = 0; c < AXI_CLIENTS; c++) begin
      for (int p = 0; p < PATTERNS; p++) begin
        logic [RD_HELD_W-1:0] rd_held;
        logic [WR_HELD_W-1:0] wr_held;
        rd_held = '0;
        wr_held = '0;
        for (int o = 0; o < OTHERS; o++) begin
          if (p[o]) begin
            rd_held = rd_held + rd_lack[other(c, o)];
            wr_held = wr_held + wr_lack[other(c, o)];
          end
        end
        rd_spare[c][p] = RD_HELD_W'(rd_free_r) > rd_held;
        wr_spare[c][p] = WR_HELD_W'(wr_free_r) > wr_held;
      end
    end
  end

  // Clients allowed to issue
  always_comb begin
    for (int c = 0; c < AXI_CLIENTS; c++) begin
      rd_allowed[c] = rd_in_reserve[c] ? (rd_free_r != '0) : rd_spare[c][others(i_ar_valid, c)];
      wr_allowed[c] = wr_in_reserve[c] ? (wr_free_r != '0) : wr_spare[c][others(i_aw_valid, c)];
    end
  end

  // ==========================================================================
  // Read address
  // ==========================================================================

  logic      [AXI_CLIENTS-1:0] ar_grant;
  logic                        ar_load;
  logic                        ar_valid_r;
  hy_axi_a_t                   ar_r;
  logic      [    AXI_IDW-1:0] ar_id_r;
  hy_axi_a_t                   ar_sel;
  logic      [    AXI_IDW-1:0] ar_id_sel;

  hy_arb_rr #(
      .N(AXI_CLIENTS)
  ) u_ar_arb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (i_ar_valid & rd_allowed),
      .i_take (ar_load),
      .o_grant(ar_grant)
  );

  assign ar_load    = (!ar_valid_r || i_axi_arready) && (ar_grant != '0);
  assign o_ar_ready = ar_load ? ar_grant : '0;

  always_comb begin
    ar_sel    = '0;
    ar_id_sel = '0;
    for (int c = 0; c < AXI_CLIENTS; c++) begin
      if (ar_grant[c]) begin
        ar_sel    = i_ar[c];
        ar_id_sel = CLIENT_ID[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_load) begin
      ar_valid_r <= 1'b1;
    end else if (i_axi_arready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      ar_r    <= ar_sel;
      ar_id_r <= ar_id_sel;
    end
  end

  assign o_axi_arvalid = ar_valid_r;
  assign o_axi_arid    = ar_id_r;
  assign o_axi_araddr  = ar_r.addr;
  assign o_axi_arlen   = ar_r.len;
  assign o_axi_arsize  = 3'(AXI_SIZE);
  assign o_axi_arburst = BURST_INCR;

  // ==========================================================================
  // Write address
  // ==========================================================================

  logic      [AXI_CLIENTS-1:0] aw_grant;
  logic                        aw_load;
  logic                        aw_valid_r;
  hy_axi_a_t                   aw_r;
  logic      [   CLIENT_W-1:0] aw_client_r;
  hy_axi_a_t                   aw_sel;
  logic      [   CLIENT_W-1:0] aw_client_sel;
  logic                        aw_fire;
  logic                        worder_ready;

  hy_arb_rr #(
      .N(AXI_CLIENTS)
  ) u_aw_arb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (i_aw_valid & wr_allowed),
      .i_take (aw_load),
      .o_grant(aw_grant)
  );

  assign aw_fire    = aw_valid_r && i_axi_awready;
  assign aw_load    = (!aw_valid_r || i_axi_awready) && (aw_grant != '0);
  assign o_aw_ready = aw_load ? aw_grant : '0;

  always_comb begin
    aw_sel        = '0;
    aw_client_sel = '0;
    for (int c = 0; c < AXI_CLIENTS; c++) begin
      if (aw_grant[c]) begin
        aw_sel        = i_aw[c];
        aw_client_sel = CLIENT_W'(c);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (aw_load) begin
      aw_valid_r <= 1'b1;
    end else if (aw_fire) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      aw_r        <= aw_sel;
      aw_client_r <= aw_client_sel;
    end
  end

  assign o_axi_awvalid = aw_valid_r;
  assign o_axi_awid    = CLIENT_ID[aw_client_r];
  assign o_axi_awaddr  = aw_r.addr;
  assign o_axi_awlen   = aw_r.len;
  assign o_axi_awsize  = 3'(AXI_SIZE);
  assign o_axi_awburst = BURST_INCR;

  // ==========================================================================
  // Write data in address order
  // ==========================================================================

  // A client's ID is queued when its AW is accepted on the bus, so a W
  // beat always leaves at least one clock after its address. The FIFO
  // holds one entry per write between its AW and its last W beat, so the
  // write budget bounds it and it is never full when an AW goes out.
  localparam int WORDER_CNT_W = $clog2(AXI_MAX_WR + 1);

  logic                         worder_valid;
  logic      [    CLIENT_W-1:0] worder_client;
  logic      [WORDER_CNT_W-1:0] worder_count;
  logic                         w_load;
  logic                         w_valid_r;
  hy_axi_w_t                    w_r;
  hy_axi_w_t                    w_sel;
  logic                         w_src_valid;

  hy_fifo #(
      .WIDTH(CLIENT_W),
      .DEPTH(AXI_MAX_WR)
  ) u_worder (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_fire),
      .o_ready(worder_ready),
      .i_data (aw_client_r),
      .o_valid(worder_valid),
      .i_ready(w_load && w_sel.last),
      .o_data (worder_client),
      .o_count(worder_count)
  );

  assign w_src_valid = worder_valid && i_w_valid[worder_client];
  assign w_sel       = i_w[worder_client];
  assign w_load      = w_src_valid && (!w_valid_r || i_axi_wready);

  always_comb begin
    o_w_ready = '0;
    o_w_ready[worder_client] = w_load;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
    end else if (w_load) begin
      w_valid_r <= 1'b1;
    end else if (i_axi_wready) begin
      w_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      w_r <= w_sel;
    end
  end

  assign o_axi_wvalid = w_valid_r;
  assign o_axi_wdata  = w_r.data;
  assign o_axi_wstrb  = w_r.strb;
  assign o_axi_wlast  = w_r.last;

  // ==========================================================================
  // Read data and write response routing
  // ==========================================================================

  logic                        ready_r;
  logic      [AXI_CLIENTS-1:0] r_hit;
  logic      [AXI_CLIENTS-1:0] b_hit;
  logic      [AXI_CLIENTS-1:0] r_valid_r;
  hy_axi_r_t                   r_r;
  logic      [AXI_CLIENTS-1:0] b_valid_r;
  hy_axi_b_t                   b_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  assign o_axi_rready = ready_r;
  assign o_axi_bready = ready_r;

  always_comb begin
    for (int c = 0; c < AXI_CLIENTS; c++) begin
      r_hit[c] = i_axi_rvalid && ready_r && (i_axi_rid == CLIENT_ID[c]);
      b_hit[c] = i_axi_bvalid && ready_r && (i_axi_bid == CLIENT_ID[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= '0;
      b_valid_r <= '0;
    end else begin
      r_valid_r <= r_hit;
      b_valid_r <= b_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_rvalid) begin
      r_r.data <= i_axi_rdata;
      r_r.resp <= i_axi_rresp;
      r_r.last <= i_axi_rlast;
    end
    if (i_axi_bvalid) begin
      b_r <= i_axi_bresp;
    end
  end

  assign o_r_valid = r_valid_r;
  assign o_b_valid = b_valid_r;

  always_comb begin
    for (int c = 0; c < AXI_CLIENTS; c++) begin
      o_r[c] = r_r;
      o_b[c] = b_r;
    end
  end

  // ==========================================================================
  // Error and beat events
  // ==========================================================================

  hy_axi_events_t events_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
    end else begin
      events_r.rd_err  <= i_axi_rvalid && ready_r && i_axi_rresp[1];
      events_r.wr_err  <= i_axi_bvalid && ready_r && i_axi_bresp[1];
      events_r.rd_beat <= i_axi_rvalid && ready_r;
      events_r.wr_beat <= o_axi_wvalid && i_axi_wready;
    end
  end

  assign o_events = events_r;

  // ==========================================================================
  // Outstanding counts
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_count_r <= '0;
      wr_count_r <= '0;
    end else begin
      for (int c = 0; c < AXI_CLIENTS; c++) begin
        rd_count_r[c] <= rd_count_r[c] + RD_CNT_W'(o_ar_ready[c])
                       - RD_CNT_W'(r_hit[c] && i_axi_rlast);
        wr_count_r[c] <= wr_count_r[c] + WR_CNT_W'(o_aw_ready[c]) - WR_CNT_W'(b_hit[c]);
      end
    end
  end

  // Free credits at the master
  logic rd_done;
  logic wr_done;

  assign rd_done = (r_hit != '0) && i_axi_rlast;
  assign wr_done = (b_hit != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_free_r <= RD_CNT_W'(AXI_MAX_RD);
      wr_free_r <= WR_CNT_W'(AXI_MAX_WR);
    end else begin
      rd_free_r <= rd_free_r - RD_CNT_W'(ar_load) + RD_CNT_W'(rd_done);
      wr_free_r <= wr_free_r - WR_CNT_W'(aw_load) + WR_CNT_W'(wr_done);
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [RD_CNT_W+1:0]    rd_total;
  logic [WR_CNT_W+1:0]    wr_total;
  logic [AXI_CLIENTS-1:0] rd_busy;
  logic [AXI_CLIENTS-1:0] wr_busy;

  always_comb begin
    rd_total = '0;
    wr_total = '0;
    for (int c = 0; c < AXI_CLIENTS; c++) begin
      rd_total   = rd_total + (RD_CNT_W + 2)'(rd_count_r[c]);
      wr_total   = wr_total + (WR_CNT_W + 2)'(wr_count_r[c]);
      rd_busy[c] = (rd_count_r[c] != '0);
      wr_busy[c] = (wr_count_r[c] != '0);
    end
  end

  // Beats left in each write burst whose address has gone out, in order
  int unsigned aw_len_queue[$];
  int unsigned w_beat;
  logic        w_order_ok;
  logic        w_last_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_len_queue.delete();
      w_beat <= 0;
    end else begin
      if (o_axi_wvalid && i_axi_wready) begin
        if (o_axi_wlast) begin
          void'(aw_len_queue.pop_front());
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      if (o_axi_awvalid && i_axi_awready) begin
        aw_len_queue.push_back(int'(o_axi_awlen));
      end
    end
  end

  always_comb begin
    w_order_ok = (aw_len_queue.size() != 0);
    w_last_ok  = w_order_ok && (o_axi_wlast == (w_beat == aw_len_queue[0]));
  end

  // Master port one clock back
  logic                 ar_wait_r;
  logic                 aw_wait_r;
  logic                 w_wait_r;
  logic                 w_fire_r;
  logic                 b_fire_r;
  logic [  AXI_IDW-1:0] ar_id_last_r;
  logic [   AXI_AW-1:0] ar_addr_last_r;
  logic [          7:0] ar_len_last_r;
  logic [  AXI_IDW-1:0] aw_id_last_r;
  logic [   AXI_AW-1:0] aw_addr_last_r;
  logic [          7:0] aw_len_last_r;
  logic [   AXI_DW-1:0] w_data_last_r;
  logic [AXI_STRBW-1:0] w_strb_last_r;
  logic                 wlast_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_wait_r <= 1'b0;
      aw_wait_r <= 1'b0;
      w_wait_r  <= 1'b0;
      w_fire_r  <= 1'b0;
      b_fire_r  <= 1'b0;
    end else begin
      ar_wait_r <= o_axi_arvalid && !i_axi_arready;
      aw_wait_r <= o_axi_awvalid && !i_axi_awready;
      w_wait_r  <= o_axi_wvalid && !i_axi_wready;
      w_fire_r  <= o_axi_wvalid && i_axi_wready;
      b_fire_r  <= i_axi_bvalid && o_axi_bready;
    end
  end

  always_ff @(posedge i_clk) begin
    ar_id_last_r   <= o_axi_arid;
    ar_addr_last_r <= o_axi_araddr;
    ar_len_last_r  <= o_axi_arlen;
    aw_id_last_r   <= o_axi_awid;
    aw_addr_last_r <= o_axi_awaddr;
    aw_len_last_r  <= o_axi_awlen;
    w_data_last_r  <= o_axi_wdata;
    w_strb_last_r  <= o_axi_wstrb;
    wlast_last_r   <= o_axi_wlast;
  end

  logic ar_held;
  logic aw_held;
  logic w_held;

  assign ar_held = o_axi_arvalid && o_axi_arid == ar_id_last_r && o_axi_araddr == ar_addr_last_r
                && o_axi_arlen == ar_len_last_r;
  assign aw_held = o_axi_awvalid && o_axi_awid == aw_id_last_r && o_axi_awaddr == aw_addr_last_r
                && o_axi_awlen == aw_len_last_r;
  assign w_held  = o_axi_wvalid && o_axi_wdata == w_data_last_r && o_axi_wstrb == w_strb_last_r
                && o_axi_wlast == wlast_last_r;

  property p_rd_total;
    @(posedge i_clk) disable iff (!i_rst_n) rd_total <= (RD_CNT_W + 2)'(AXI_MAX_RD);
  endproperty
  assert property (p_rd_total);

  property p_wr_total;
    @(posedge i_clk) disable iff (!i_rst_n) wr_total <= (WR_CNT_W + 2)'(AXI_MAX_WR);
  endproperty
  assert property (p_wr_total);

  property p_rd_free;
    @(posedge i_clk) disable iff (!i_rst_n)
      (RD_CNT_W + 2)'(rd_free_r) + rd_total == (RD_CNT_W + 2)'(AXI_MAX_RD);
  endproperty
  assert property (p_rd_free);

  property p_wr_free;
    @(posedge i_clk) disable iff (!i_rst_n)
      (WR_CNT_W + 2)'(wr_free_r) + wr_total == (WR_CNT_W + 2)'(AXI_MAX_WR);
  endproperty
  assert property (p_wr_free);

  property p_sched_no_write;
    @(posedge i_clk) disable iff (!i_rst_n) wr_count_r[1] == '0;
  endproperty
  assert property (p_sched_no_write);

  property p_w_after_aw;
    @(posedge i_clk) disable iff (!i_rst_n) o_axi_wvalid |-> w_order_ok;
  endproperty
  assert property (p_w_after_aw);

  property p_w_last;
    @(posedge i_clk) disable iff (!i_rst_n) o_axi_wvalid |-> w_last_ok;
  endproperty
  assert property (p_w_last);

  property p_w_client_order;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_w_ready != '0) |-> (o_w_ready == (AXI_CLIENTS'(1) << worder_client));
  endproperty
  assert property (p_w_client_order);

  property p_worder_room;
    @(posedge i_clk) disable iff (!i_rst_n) aw_valid_r |-> worder_ready;
  endproperty
  assert property (p_worder_room);

  property p_worder_bound;
    @(posedge i_clk) disable iff (!i_rst_n) worder_count <= WORDER_CNT_W'(AXI_MAX_WR);
  endproperty
  assert property (p_worder_bound);

  property p_r_known_id;
    @(posedge i_clk) disable iff (!i_rst_n) i_axi_rvalid |-> (r_hit != '0);
  endproperty
  assert property (p_r_known_id);

  property p_rd_err_on_beat;
    @(posedge i_clk) disable iff (!i_rst_n) o_events.rd_err |-> o_events.rd_beat;
  endproperty
  assert property (p_rd_err_on_beat);

  property p_wr_err_on_response;
    @(posedge i_clk) disable iff (!i_rst_n) o_events.wr_err |-> b_fire_r;
  endproperty
  assert property (p_wr_err_on_response);

  property p_wr_beat_on_handshake;
    @(posedge i_clk) disable iff (!i_rst_n) o_events.wr_beat |-> w_fire_r;
  endproperty
  assert property (p_wr_beat_on_handshake);

  property p_b_known_id;
    @(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> (b_hit != '0);
  endproperty
  assert property (p_b_known_id);

  property p_r_outstanding;
    @(posedge i_clk) disable iff (!i_rst_n) i_axi_rvalid |-> ((r_hit & rd_busy) != '0);
  endproperty
  assert property (p_r_outstanding);

  property p_b_outstanding;
    @(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> ((b_hit & wr_busy) != '0);
  endproperty
  assert property (p_b_outstanding);

  property p_ar_stable;
    @(posedge i_clk) disable iff (!i_rst_n) ar_wait_r |-> ar_held;
  endproperty
  assert property (p_ar_stable);

  property p_aw_stable;
    @(posedge i_clk) disable iff (!i_rst_n) aw_wait_r |-> aw_held;
  endproperty
  assert property (p_aw_stable);

  property p_w_stable;
    @(posedge i_clk) disable iff (!i_rst_n) w_wait_r |-> w_held;
  endproperty
  assert property (p_w_stable);

  // Each returned beat and response goes to one client
  logic r_one_client;
  logic b_one_client;

  assign r_one_client = (o_r_valid & (o_r_valid - 1'b1)) == '0;
  assign b_one_client = (o_b_valid & (o_b_valid - 1'b1)) == '0;

  property p_r_one_client;
    @(posedge i_clk) disable iff (!i_rst_n) r_one_client;
  endproperty
  assert property (p_r_one_client);

  property p_b_one_client;
    @(posedge i_clk) disable iff (!i_rst_n) b_one_client;
  endproperty
  assert property (p_b_one_client);

  // Client ready only to a requesting client
  property p_ar_ready_requested;
    @(posedge i_clk) disable iff (!i_rst_n) (o_ar_ready & ~i_ar_valid) == '0;
  endproperty
  assert property (p_ar_ready_requested);

  property p_aw_ready_requested;
    @(posedge i_clk) disable iff (!i_rst_n) (o_aw_ready & ~i_aw_valid) == '0;
  endproperty
  assert property (p_aw_ready_requested);

  property p_ar_aligned;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid |-> (o_axi_araddr[AXI_SIZE-1:0] == '0) && (o_axi_arlen < 8'd16)
                        && (13'(o_axi_araddr[11:AXI_SIZE]) + 13'(o_axi_arlen) < 13'(4096 >> AXI_SIZE));
  endproperty
  assert property (p_ar_aligned);

  property p_aw_aligned;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid |-> (o_axi_awaddr[AXI_SIZE-1:0] == '0) && (o_axi_awlen < 8'd16)
                        && (13'(o_axi_awaddr[11:AXI_SIZE]) + 13'(o_axi_awlen) < 13'(4096 >> AXI_SIZE));
  endproperty
  assert property (p_aw_aligned);
`endif

`ifndef SYNTHESIS
  // ==========================================================================
  // Formal properties, simulation form
  // ==========================================================================

  // Credits that requesting clients lack of their reserves, and clocks in
  // which a requesting client below its reserve found a credit free and the
  // address register open but was not granted
  localparam int WAIT_W = CLIENT_W + 1;

  logic [   RD_CNT_W+1:0]             rd_held_req;
  logic [   WR_CNT_W+1:0]             wr_held_req;
  logic [AXI_CLIENTS-1:0]             rd_owed;
  logic [AXI_CLIENTS-1:0]             wr_owed;
  logic [AXI_CLIENTS-1:0]             rd_open_clock;
  logic [AXI_CLIENTS-1:0]             wr_open_clock;
  logic [AXI_CLIENTS-1:0][WAIT_W-1:0] rd_wait_r;
  logic [AXI_CLIENTS-1:0][WAIT_W-1:0] wr_wait_r;

  always_comb begin
    rd_held_req = '0;
    wr_held_req = '0;
    for (int c = 0; c < AXI_CLIENTS; c++) begin
      rd_owed[c] = i_ar_valid[c] && (int'(rd_count_r[c]) < RD_RESERVE[c]);
      wr_owed[c] = i_aw_valid[c] && (int'(wr_count_r[c]) < WR_RESERVE[c]);
      if (rd_owed[c]) begin
        rd_held_req = rd_held_req + (RD_CNT_W + 2)'(RD_RESERVE[c] - int'(rd_count_r[c]));
      end
      if (wr_owed[c]) begin
        wr_held_req = wr_held_req + (WR_CNT_W + 2)'(WR_RESERVE[c] - int'(wr_count_r[c]));
      end
      rd_open_clock[c] = rd_owed[c] && (rd_total < (RD_CNT_W + 2)'(AXI_MAX_RD))
                      && (!o_axi_arvalid || i_axi_arready);
      wr_open_clock[c] = wr_owed[c] && (wr_total < (WR_CNT_W + 2)'(AXI_MAX_WR))
                      && (!o_axi_awvalid || i_axi_awready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_wait_r <= '0;
      wr_wait_r <= '0;
    end else begin
      for (int c = 0; c < AXI_CLIENTS; c++) begin
        if (!rd_owed[c] || o_ar_ready[c]) begin
          rd_wait_r[c] <= '0;
        end else if (rd_open_clock[c]) begin
          rd_wait_r[c] <= rd_wait_r[c] + 1'b1;
        end
        if (!wr_owed[c] || o_aw_ready[c]) begin
          wr_wait_r[c] <= '0;
        end else if (wr_open_clock[c]) begin
          wr_wait_r[c] <= wr_wait_r[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < AXI_CLIENTS; c++) begin : g_formal_client
    // Reserves of requesting clients held back from borrowers
    property p_formal_rd_reserve_held;
      @(posedge i_clk) disable iff (!i_rst_n)
        (o_ar_ready[c] && (int'(rd_count_r[c]) >= RD_RESERVE[c]))
        |-> ((RD_CNT_W + 2)'(AXI_MAX_RD) - rd_total > rd_held_req);
    endproperty
    assert property (p_formal_rd_reserve_held);

    property p_formal_wr_reserve_held;
      @(posedge i_clk) disable iff (!i_rst_n)
        (o_aw_ready[c] && (int'(wr_count_r[c]) >= WR_RESERVE[c]))
        |-> ((WR_CNT_W + 2)'(AXI_MAX_WR) - wr_total > wr_held_req);
    endproperty
    assert property (p_formal_wr_reserve_held);

    // A client below its reserve is refused only for a full master or a
    // full address register
    property p_formal_rd_reserve_served;
      @(posedge i_clk) disable iff (!i_rst_n) rd_open_clock[c] |-> (o_ar_ready != '0);
    endproperty
    assert property (p_formal_rd_reserve_served);

    property p_formal_wr_reserve_served;
      @(posedge i_clk) disable iff (!i_rst_n) wr_open_clock[c] |-> (o_aw_ready != '0);
    endproperty
    assert property (p_formal_wr_reserve_served);

    // Granted at the latest in the third such clock
    property p_formal_rd_reserve_wait;
      @(posedge i_clk) disable iff (!i_rst_n) rd_wait_r[c] < WAIT_W'(AXI_CLIENTS);
    endproperty
    assert property (p_formal_rd_reserve_wait);

    property p_formal_wr_reserve_wait;
      @(posedge i_clk) disable iff (!i_rst_n) wr_wait_r[c] < WAIT_W'(AXI_CLIENTS);
    endproperty
    assert property (p_formal_wr_reserve_wait);

    property p_formal_r_open;
      @(posedge i_clk) disable iff (!i_rst_n) r_hit[c] |-> (rd_count_r[c] != '0);
    endproperty
    assert property (p_formal_r_open);
  end

  property p_formal_rready;
    @(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && i_axi_rvalid |-> o_axi_rready;
  endproperty
  assert property (p_formal_rready);
`endif

endmodule
