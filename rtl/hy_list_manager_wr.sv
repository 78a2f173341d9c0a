// ============================================================================
// hy_list_manager_wr.sv : list manager AXI write port
// ============================================================================

module hy_list_manager_wr
  import hy_pkg::*;
  import hy_list_manager_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Records, one 32-byte burst each
    input  logic                    i_rec_valid,
    output logic                    o_rec_ready,
    input  logic       [AXI_AW-1:0] i_rec_addr,
    input  hy_record_t              i_rec_data,

    // List writes, one beat each, per lane
    input  logic      [1:0] i_lane_valid,
    output logic      [1:0] o_lane_ready,
    input  hy_lm_wr_t [1:0] i_lane_wr,

    output logic      o_aw_valid,
    input  logic      i_aw_ready,
    output hy_axi_a_t o_aw,
    output logic      o_w_valid,
    input  logic      i_w_ready,
    output hy_axi_w_t o_w,
    input  logic      i_b_valid,
    // Only the error bit of a response matters
    /* verilator lint_off UNUSEDSIGNAL */
    input  hy_axi_b_t i_b,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic              o_slot_done_valid,
    output logic [SLOT_W-1:0] o_slot_done,
    output logic              o_err,
    output logic              o_idle
);

  localparam int SOURCES = 3;
  localparam int SRC_REC = 0;
  localparam int REC_BEATS = RECORD_BYTES / BEAT_BYTES;
  localparam int FIFO_DEPTH = 4;
  localparam int ORDER_DEPTH = 8;
  localparam int TRACK_DEPTH = AXI_MAX_WR;

  typedef struct packed {
    logic [AXI_AW-1:0] addr;
    logic              slot_valid;
    logic [SLOT_W-1:0] slot;
  } aw_entry_t;

  typedef struct packed {
    logic [AXI_DW-1:0]    data;
    logic [AXI_STRBW-1:0] strb;
  } w_entry_t;

  typedef struct packed {
    logic              slot_valid;
    logic [SLOT_W-1:0] slot;
  } track_t;

  // ==========================================================================
  // Source queues
  // ==========================================================================

  logic       [SOURCES-1:0] aw_q_valid;
  logic       [SOURCES-1:0] aw_q_pop;
  aw_entry_t  [SOURCES-1:0] aw_q_data;
  logic       [SOURCES-1:0] aw_q_ready;
  logic       [SOURCES-1:0] w_q_ready;
  logic       [SOURCES-1:0] src_push;
  aw_entry_t  [SOURCES-1:0] aw_q_in;
  logic       [        1:0] lane_w_valid;
  w_entry_t   [        1:0] lane_w_data;
  logic       [        1:0] lane_w_pop;
  logic                     rec_w_valid;
  hy_record_t               rec_w_data;
  logic                     rec_w_pop;
  logic       [SOURCES-1:0] w_q_empty;

  localparam int COUNT_W = $clog2(FIFO_DEPTH + 1);

  logic [SOURCES-1:0][COUNT_W-1:0] aw_count;
  logic [SOURCES-1:0][COUNT_W-1:0] w_count;

  assign o_rec_ready = aw_q_ready[SRC_REC] && w_q_ready[SRC_REC];
  assign src_push[SRC_REC] = i_rec_valid && o_rec_ready;
  assign aw_q_in[SRC_REC] = aw_entry_t'{addr: i_rec_addr, slot_valid: 1'b0, slot: '0};

  hy_fifo #(
      .WIDTH($bits(hy_record_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_rec_w_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(src_push[SRC_REC]),
      .o_ready(w_q_ready[SRC_REC]),
      .i_data (i_rec_data),
      .o_valid(rec_w_valid),
      .i_ready(rec_w_pop),
      .o_data (rec_w_data),
      .o_count(w_count[SRC_REC])
  );

  assign w_q_empty[SRC_REC] = !rec_w_valid;

  for (genvar l = 0; l < 2; l++) begin : g_lane
    assign o_lane_ready[l] = aw_q_ready[l+1] && w_q_ready[l+1];
    assign src_push[l+1] = i_lane_valid[l] && o_lane_ready[l];
    assign aw_q_in[l+1] = aw_entry_t'{
            addr: i_lane_wr[l].addr,
            slot_valid: i_lane_wr[l].slot_valid,
            slot: i_lane_wr[l].slot
        };
    assign w_q_empty[l+1] = !lane_w_valid[l];

    hy_fifo #(
        .WIDTH($bits(w_entry_t)),
        .DEPTH(FIFO_DEPTH)
    ) u_w_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(src_push[l+1]),
        .o_ready(w_q_ready[l+1]),
        .i_data (w_entry_t'{data: i_lane_wr[l].data, strb: i_lane_wr[l].strb}),
        .o_valid(lane_w_valid[l]),
        .i_ready(lane_w_pop[l]),
        .o_data (lane_w_data[l]),
        .o_count(w_count[l+1])
    );
  end

  for (genvar s = 0; s < SOURCES; s++) begin : g_src
    hy_fifo #(
        .WIDTH($bits(aw_entry_t)),
        .DEPTH(FIFO_DEPTH)
    ) u_aw_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(src_push[s]),
        .o_ready(aw_q_ready[s]),
        .i_data (aw_q_in[s]),
        .o_valid(aw_q_valid[s]),
        .i_ready(aw_q_pop[s]),
        .o_data (aw_q_data[s]),
        .o_count(aw_count[s])
    );
  end

  // ==========================================================================
  // Address channel
  // ==========================================================================

  // The address is moved into a holding register before it is offered, so
  // AWVALID never drops and the payload never changes while it waits.
  logic                                  aw_valid_r;
  aw_entry_t                             aw_r;
  logic      [                      1:0] aw_src_r;
  logic      [              SOURCES-1:0] grant;
  logic                                  aw_load;
  logic                                  order_push;
  logic                                  order_room;
  logic                                  track_room;
  logic                                  order_valid;
  logic      [                      1:0] order_src;
  logic                                  order_pop;
  logic      [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic                                  track_valid;
  track_t                                track_head;
  logic      [$clog2(TRACK_DEPTH+1)-1:0] track_count;
  logic                                  room;

  assign room    = (32'(order_count) + 32'(aw_valid_r) < ORDER_DEPTH)
                && (32'(track_count) + 32'(aw_valid_r) < TRACK_DEPTH);
  assign aw_load = (!aw_valid_r || i_aw_ready) && (aw_q_valid != '0) && room;

  hy_arb_rr #(
      .N(SOURCES)
  ) u_aw_arb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (aw_q_valid),
      .i_take (aw_load),
      .o_grant(grant)
  );

  always_comb begin
    aw_q_pop = '0;
    if (aw_load) begin
      aw_q_pop = grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (aw_load) begin
      aw_valid_r <= 1'b1;
    end else if (i_aw_ready) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      for (int s = 0; s < SOURCES; s++) begin
        if (grant[s]) begin
          aw_r     <= aw_q_data[s];
          aw_src_r <= 2'(s);
        end
      end
    end
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw.addr  = aw_r.addr;
  assign o_aw.len   = (aw_src_r == 2'(SRC_REC)) ? 8'(REC_BEATS - 1) : 8'd0;
  assign order_push = aw_valid_r && i_aw_ready;

  // ==========================================================================
  // Data channel, in address order
  // ==========================================================================

  hy_fifo #(
      .WIDTH(2),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(order_push),
      .o_ready(order_room),
      .i_data (aw_src_r),
      .o_valid(order_valid),
      .i_ready(order_pop),
      .o_data (order_src),
      .o_count(order_count)
  );

  localparam int BEAT_W = (REC_BEATS > 1) ? $clog2(REC_BEATS) : 1;

  logic [BEAT_W-1:0] rec_beat_r;
  logic              w_last;

  always_comb begin
    o_w_valid = 1'b0;
    o_w       = '0;
    w_last    = 1'b1;
    if (order_valid) begin
      if (order_src == 2'(SRC_REC)) begin
        o_w_valid = rec_w_valid;
        o_w.data  = AXI_DW'(rec_w_data >> (AXI_DW * rec_beat_r));
        o_w.strb  = '1;
        w_last    = (32'(rec_beat_r) == REC_BEATS - 1);
      end else begin
        o_w_valid = lane_w_valid[order_src[1]];
        o_w.data  = lane_w_data[order_src[1]].data;
        o_w.strb  = lane_w_data[order_src[1]].strb;
      end
    end
    o_w.last = w_last;
  end

  // Pops kept apart from the valid path, so W ready never loops back
  always_comb begin
    rec_w_pop  = 1'b0;
    lane_w_pop = '0;
    if (order_valid) begin
      if (order_src == 2'(SRC_REC)) begin
        rec_w_pop = o_w_valid && i_w_ready && w_last;
      end else begin
        lane_w_pop[order_src[1]] = o_w_valid && i_w_ready;
      end
    end
    order_pop = o_w_valid && i_w_ready && w_last;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_beat_r <= '0;
    end else if (o_w_valid && i_w_ready && order_src == 2'(SRC_REC)) begin
      rec_beat_r <= w_last ? '0 : rec_beat_r + 1'b1;
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  hy_fifo #(
      .WIDTH($bits(track_t)),
      .DEPTH(TRACK_DEPTH)
  ) u_track_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(order_push),
      .o_ready(track_room),
      .i_data (track_t'{slot_valid: aw_r.slot_valid, slot: aw_r.slot}),
      .o_valid(track_valid),
      .i_ready(i_b_valid),
      .o_data (track_head),
      .o_count(track_count)
  );

  assign o_slot_done_valid = i_b_valid && track_head.slot_valid;
  assign o_slot_done = track_head.slot;
  assign o_err = i_b_valid && i_b[1];
  assign o_idle = !aw_valid_r && (aw_q_valid == '0) && !order_valid && !track_valid && (&w_q_empty);

`ifndef SYNTHESIS
  logic      aw_wait_r;
  logic      w_wait_r;
  hy_axi_a_t aw_last_r;
  hy_axi_w_t w_last_r;

  always_ff @(posedge i_clk) begin
    aw_wait_r <= i_rst_n && o_aw_valid && !i_aw_ready;
    w_wait_r  <= i_rst_n && o_w_valid && !i_w_ready;
    aw_last_r <= o_aw;
    w_last_r  <= o_w;
  end

  property p_aw_stable;
    @(posedge i_clk) disable iff (!i_rst_n) aw_wait_r |-> o_aw_valid && o_aw == aw_last_r;
  endproperty
  assert property (p_aw_stable);

  property p_w_stable;
    @(posedge i_clk) disable iff (!i_rst_n) w_wait_r |-> o_w_valid && o_w == w_last_r;
  endproperty
  assert property (p_w_stable);

  // Every response belongs to an issued write
  property p_b_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> track_valid;
  endproperty
  assert property (p_b_expected);

  // Both FIFOs have room for every address that was handed out
  property p_order_room;
    @(posedge i_clk) disable iff (!i_rst_n) order_push |-> order_room && track_room;
  endproperty
  assert property (p_order_room);

  // A source's address leaves before its data
  for (genvar s = 0; s < SOURCES; s++) begin : g_count_check
    property p_address_first;
      @(posedge i_clk) disable iff (!i_rst_n) aw_count[s] <= w_count[s];
    endproperty
    assert property (p_address_first);
  end

  property p_order_has_data;
    @(posedge i_clk) disable iff (!i_rst_n)
      order_valid |-> (order_src == 2'(SRC_REC)) ? rec_w_valid : lane_w_valid[order_src[1]];
  endproperty
  assert property (p_order_has_data);
`endif

endmodule
