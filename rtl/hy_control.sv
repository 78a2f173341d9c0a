// ============================================================================
// hy_control.sv : registers, frame queue and pass sequencing
// ============================================================================

module hy_control
  import hy_pkg::*;
#(
    parameter int QUEUE_SLOTS   = 4,
    parameter int RENDER_STATES = STATES
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic        i_apb_psel,
    input  logic        i_apb_penable,
    input  logic        i_apb_pwrite,
    input  logic [15:0] i_apb_paddr,
    input  logic [31:0] i_apb_pwdata,
    input  logic [ 3:0] i_apb_pstrb,
    input  logic [ 2:0] i_apb_pprot,
    output logic [31:0] o_apb_prdata,
    output logic        o_apb_pready,
    output logic        o_apb_pslverr,
    output logic        o_irq,

    // Active frame
    output hy_desc_t                      o_desc,
    output hy_state_t [RENDER_STATES-1:0] o_state_table,
    output logic                          o_frame_start,

    // Pass sequencing
    output logic o_bin_en,
    input  logic i_bin_done,
    output logic o_bin_resume,
    input  logic i_lm_exhausted,
    output logic o_flush_req,
    input  logic i_flush_done,
    output logic o_pass_reset,
    input  logic i_pass_reset_done,
    output logic o_pass_start,
    output logic o_pass_final,
    input  logic i_pass_done,

    // Unit events
    input hy_bin_events_t    i_bin_events,
    input hy_lm_events_t     i_lm_events,
    input hy_raster_events_t i_raster_events,
    input hy_axi_events_t    i_axi_events,
    input logic              i_chain_err,
    input logic              i_shd_rsp_err,

    // Pipeline taps for the counters
    input logic          [LANES-1:0] i_early_valid,
    input logic                      i_early_ready,
    input hy_early_tap_t [LANES-1:0] i_early,
    input logic          [LANES-1:0] i_late_valid,
    input logic                      i_late_ready,
    input hy_late_tap_t  [LANES-1:0] i_late,
    input logic          [LANES-1:0] i_shd_req_valid,
    input logic          [LANES-1:0] i_shd_req_ready,
    input logic          [LANES-1:0] i_retire_valid,
    input logic                      i_tile_done
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [31:0] ID_VALUE = 32'h4859_5442;

  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_VERSION = 16'h0004;
  localparam logic [15:0] ADDR_CTRL = 16'h0008;
  localparam logic [15:0] ADDR_STATUS = 16'h000C;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] ADDR_ERR_STATUS = 16'h0018;
  localparam logic [15:0] ADDR_FRAME_PUSH = 16'h001C;
  localparam logic [15:0] ADDR_FRAMES_DONE = 16'h0020;
  localparam logic [15:0] ADDR_STAGE_FIRST = 16'h0040;
  localparam logic [15:0] ADDR_STAGE_LAST = 16'h0084;
  localparam logic [15:0] ADDR_CNT_FIRST = 16'h0100;
  localparam logic [15:0] ADDR_CNT_LAST = 16'h018C;
  localparam logic [15:0] ADDR_STATE_FIRST = 16'h1000;
  localparam logic [15:0] ADDR_STATE_LAST = ADDR_STATE_FIRST + 16'(32 * RENDER_STATES - 4);

  // Bits of IRQ_STATUS and ERR_STATUS
  localparam int IRQ_FRAME_DONE = 0;
  localparam int IRQ_ERROR = 1;
  localparam int IRQ_BITS = 2;

  localparam int ERR_AXI_READ = 0;
  localparam int ERR_AXI_WRITE = 1;
  localparam int ERR_LIST_CHAIN = 2;
  localparam int ERR_SHADER_RSP = 3;
  localparam int ERR_MALFORMED = 4;
  localparam int ERR_PUSH = 5;
  localparam int ERR_BITS = 6;

  localparam int COUNTERS = 18;
  localparam int CNT_INC_W = 3;

  localparam int SLOT_W = $clog2(QUEUE_SLOTS);
  localparam int STATE_ROW_W = $clog2(RENDER_STATES);
  localparam int LEVEL_W = $clog2(QUEUE_SLOTS + 1);

  // ==========================================================================
  // State
  // ==========================================================================

  logic                     freeze_r;
  logic      [IRQ_BITS-1:0] irq_status_r;
  logic      [IRQ_BITS-1:0] irq_enable_r;
  logic      [ERR_BITS-1:0] err_status_r;
  logic      [        31:0] frames_done_r;

  hy_phase_e                phase;
  logic                     partial;
  logic                     final_pass;
  logic      [  SLOT_W-1:0] head_r;
  logic      [ LEVEL_W-1:0] level_r;
  hy_desc_t                 slot_desc_r   [QUEUE_SLOTS];
  hy_desc_t                 desc_r;
  hy_desc_t                 stage_desc;
  logic                     desc_ok;
  logic      [        31:0] stage_rdata;

  logic                     frame_done;
  logic                     push_done;
  logic                     load_done;
  logic                     load_start;
  logic                     push_accept;
  logic                     push_refuse;
  logic      [ERR_BITS-1:0] err_set;
  logic                     counter_clear;

  // ==========================================================================
  // APB access
  // ==========================================================================

  typedef enum logic [1:0] {
    APB_IDLE  = 2'd0,
    APB_STATE = 2'd1,
    APB_PUSH  = 2'd2
  } apb_state_e;

  apb_state_e               apb_state_r;
  logic                     pready_r;
  logic                     pslverr_r;
  logic       [       31:0] prdata_r;
  logic                     access;
  logic       [       15:0] addr;
  logic                     hit_stage;
  logic                     hit_counter;
  logic                     hit_state;
  logic       [        4:0] stage_index;
  logic       [       31:0] strb_mask;
  logic                     mapped;
  logic                     read_only;
  logic       [       31:0] rd_value;
  logic                     wr_en;
  logic                     state_rd;
  logic                     state_wr;
  logic                     state_done;
  logic       [       31:0] state_rdata;
  logic                     push_req;
  logic       [       31:0] counter_data;
  logic       [LEVEL_W-1:0] slot_free;

  assign access      = i_apb_psel && i_apb_penable && !pready_r && (apb_state_r == APB_IDLE);
  assign addr        = i_apb_paddr;
  assign hit_stage   = (addr >= ADDR_STAGE_FIRST) && (addr <= ADDR_STAGE_LAST);
  assign hit_counter = (addr >= ADDR_CNT_FIRST) && (addr <= ADDR_CNT_LAST);
  assign hit_state   = (addr >= ADDR_STATE_FIRST) && (addr <= ADDR_STATE_LAST);
  assign stage_index = 5'((addr - ADDR_STAGE_FIRST) >> 2);

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      strb_mask[8*b+:8] = {8{i_apb_pstrb[b]}};
    end
  end

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    rd_value  = '0;
    if (addr[1:0] != 2'b00) begin
      mapped = 1'b0;
    end else if (hit_stage) begin
      rd_value = stage_rdata;
    end else if (hit_counter) begin
      read_only = 1'b1;
      rd_value  = counter_data;
    end else if (hit_state) begin
      rd_value = '0;
    end else begin
      case (addr)
        ADDR_ID: begin
          read_only = 1'b1;
          rd_value  = ID_VALUE;
        end
        ADDR_VERSION: begin
          read_only = 1'b1;
          rd_value  = {8'(TILE_PX), 7'd0, SMALL_BUILD, 8'(VERSION_MAJOR), 8'(VERSION_MINOR)};
        end
        ADDR_CTRL:       rd_value = {30'd0, freeze_r, 1'b0};
        ADDR_STATUS: begin
          read_only = 1'b1;
          rd_value = {24'd0, partial, 3'(level_r), phase, (phase != PHASE_IDLE) || (level_r != '0)};
        end
        ADDR_IRQ_STATUS: rd_value = 32'(irq_status_r);
        ADDR_IRQ_ENABLE: rd_value = 32'(irq_enable_r);
        ADDR_ERR_STATUS: rd_value = 32'(err_status_r);
        ADDR_FRAME_PUSH: rd_value = '0;
        ADDR_FRAMES_DONE: begin
          read_only = 1'b1;
          rd_value  = frames_done_r;
        end
        default:         mapped = 1'b0;
      endcase
    end
  end

  assign wr_en       = access && i_apb_pwrite && mapped && !read_only;
  assign state_rd    = access && !i_apb_pwrite && mapped && hit_state;
  assign state_wr    = wr_en && hit_state;
  assign push_req    = wr_en && (addr == ADDR_FRAME_PUSH) && i_apb_pwdata[0] && i_apb_pstrb[0];
  assign slot_free   = LEVEL_W'(QUEUE_SLOTS) - level_r;
  assign push_accept = push_req && desc_ok && (slot_free != '0);
  assign push_refuse = push_req && !push_accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_state_r <= APB_IDLE;
      pready_r    <= 1'b0;
      pslverr_r   <= 1'b0;
      prdata_r    <= '0;
    end else begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      case (apb_state_r)
        APB_IDLE: begin
          if (access) begin
            if (state_rd || state_wr) begin
              apb_state_r <= APB_STATE;
            end else if (push_accept) begin
              apb_state_r <= APB_PUSH;
            end else begin
              pready_r  <= 1'b1;
              pslverr_r <= !mapped || (i_apb_pwrite && read_only) || push_refuse;
              prdata_r  <= i_apb_pwrite ? '0 : rd_value;
            end
          end
        end
        APB_STATE: begin
          if (state_done) begin
            apb_state_r <= APB_IDLE;
            pready_r    <= 1'b1;
            prdata_r    <= state_rdata;
          end
        end
        APB_PUSH: begin
          if (push_done) begin
            apb_state_r <= APB_IDLE;
            pready_r    <= 1'b1;
            prdata_r    <= '0;
          end
        end
        default: apb_state_r <= APB_IDLE;
      endcase
    end
  end

  assign o_apb_pready  = pready_r;
  assign o_apb_pslverr = pslverr_r;
  assign o_apb_prdata  = prdata_r;

  // Protection attributes carry no meaning for this block
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] pprot_unused;
  assign pprot_unused = i_apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Descriptor staging
  // ==========================================================================

  hy_control_stage u_stage (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_wr       (wr_en && hit_stage),
      .i_index    (stage_index),
      .i_wdata    (i_apb_pwdata),
      .i_strb_mask(strb_mask),
      .o_rdata    (stage_rdata),
      .o_desc     (stage_desc),
      .o_desc_ok  (desc_ok)
  );

  // ==========================================================================
  // Register writes
  // ==========================================================================

  assign counter_clear = wr_en && (addr == ADDR_CTRL) && i_apb_pstrb[0] && i_apb_pwdata[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freeze_r     <= 1'b0;
      irq_enable_r <= '0;
    end else if (wr_en) begin
      if (addr == ADDR_CTRL && i_apb_pstrb[0]) begin
        freeze_r <= i_apb_pwdata[1];
      end
      if (addr == ADDR_IRQ_ENABLE && i_apb_pstrb[0]) begin
        irq_enable_r <= i_apb_pwdata[IRQ_BITS-1:0];
      end
    end
  end

  // Sticky status, a new event wins over a clear in the same clock
  assign err_set[ERR_AXI_READ]   = i_axi_events.rd_err;
  assign err_set[ERR_AXI_WRITE]  = i_axi_events.wr_err;
  assign err_set[ERR_LIST_CHAIN] = i_chain_err;
  assign err_set[ERR_SHADER_RSP] = i_shd_rsp_err;
  assign err_set[ERR_MALFORMED]  = i_bin_events.tri_malformed;
  assign err_set[ERR_PUSH]       = access && push_refuse;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_status_r <= '0;
      irq_status_r <= '0;
    end else begin
      logic [ERR_BITS-1:0] err_clear;
      logic [IRQ_BITS-1:0] irq_clear;
      logic [IRQ_BITS-1:0] irq_set;
      err_clear = (wr_en && addr == ADDR_ERR_STATUS && i_apb_pstrb[0])
                ? i_apb_pwdata[ERR_BITS-1:0] : '0;
      irq_clear = (wr_en && addr == ADDR_IRQ_STATUS && i_apb_pstrb[0])
                ? i_apb_pwdata[IRQ_BITS-1:0] : '0;
      irq_set = '0;
      irq_set[IRQ_FRAME_DONE] = frame_done;
      irq_set[IRQ_ERROR] = (err_set != '0);
      err_status_r <= (err_status_r & ~err_clear) | err_set;
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
    end
  end

  assign o_irq = (irq_status_r & irq_enable_r) != '0;

  // ==========================================================================
  // Frame queue
  // ==========================================================================

  logic [SLOT_W-1:0] tail_slot;

  assign tail_slot = head_r + SLOT_W'(level_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r        <= '0;
      level_r       <= '0;
      frames_done_r <= '0;
    end else begin
      level_r <= level_r + LEVEL_W'(push_done) - LEVEL_W'(frame_done);
      if (frame_done) begin
        head_r        <= head_r + 1'b1;
        frames_done_r <= frames_done_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (access && push_accept) begin
      slot_desc_r[tail_slot] <= stage_desc;
    end
  end

  hy_control_queue #(
      .SLOTS        (QUEUE_SLOTS),
      .RENDER_STATES(RENDER_STATES)
  ) u_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_stage_rd   (state_rd),
      .i_stage_wr   (state_wr),
      .i_stage_index(addr[5+:STATE_ROW_W]),
      .i_stage_word (addr[4:2]),
      .i_stage_wdata(i_apb_pwdata),
      .i_stage_strb (i_apb_pstrb),
      .o_stage_done (state_done),
      .o_stage_rdata(state_rdata),
      .i_push       (access && push_accept),
      .i_push_slot  (tail_slot),
      .o_push_done  (push_done),
      .i_load       (load_start),
      .i_load_slot  (head_r),
      .o_load_done  (load_done),
      .o_state_table(o_state_table)
  );

  // ==========================================================================
  // Frame and pass sequencing
  // ==========================================================================

  logic pass_start;

  hy_control_seq u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_frame_queued   (level_r != '0),
      .i_load_done      (load_done),
      .o_load_start     (load_start),
      .o_frame_done     (frame_done),
      .o_phase          (phase),
      .o_partial        (partial),
      .o_final          (final_pass),
      .o_frame_start    (o_frame_start),
      .o_bin_en         (o_bin_en),
      .i_bin_done       (i_bin_done),
      .o_bin_resume     (o_bin_resume),
      .i_lm_exhausted   (i_lm_exhausted),
      .o_flush_req      (o_flush_req),
      .i_flush_done     (i_flush_done),
      .o_pass_reset     (o_pass_reset),
      .i_pass_reset_done(i_pass_reset_done),
      .o_pass_start     (pass_start),
      .i_pass_done      (i_pass_done)
  );

  always_ff @(posedge i_clk) begin
    if (load_start) begin
      desc_r <= slot_desc_r[head_r];
    end
  end

  assign o_desc       = desc_r;
  assign o_pass_start = pass_start;
  assign o_pass_final = final_pass;

  // ==========================================================================
  // Performance counters
  // ==========================================================================

  logic [STATES-1:0] may_discard;

  always_comb begin
    may_discard = '0;
    for (int k = 0; k < RENDER_STATES; k++) begin
      may_discard[k] = o_state_table[k].shader_may_discard;
    end
  end

  hy_control_counters #(
      .COUNTERS(COUNTERS),
      .INC_W   (CNT_INC_W)
  ) u_counters (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_frame_active (phase != PHASE_IDLE),
      .i_partial_start(pass_start && !final_pass),
      .i_bin_events   (i_bin_events),
      .i_lm_events    (i_lm_events),
      .i_raster_events(i_raster_events),
      .i_axi_rd_beat  (i_axi_events.rd_beat),
      .i_axi_wr_beat  (i_axi_events.wr_beat),
      .i_early_valid  (i_early_valid),
      .i_early_ready  (i_early_ready),
      .i_early        (i_early),
      .i_late_valid   (i_late_valid),
      .i_late_ready   (i_late_ready),
      .i_late         (i_late),
      .i_may_discard  (may_discard),
      .i_shd_req_valid(i_shd_req_valid),
      .i_shd_req_ready(i_shd_req_ready),
      .i_retire_valid (i_retire_valid),
      .i_tile_done    (i_tile_done),
      .i_clear        (counter_clear),
      .i_freeze       (freeze_r),
      .i_rd           (access && !i_apb_pwrite && hit_counter && (addr[1:0] == 2'b00)),
      .i_rd_index     (5'((addr - ADDR_CNT_FIRST) >> 3)),
      .i_rd_hi        (addr[2]),
      .o_rd_data      (counter_data)
  );

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  property p_level_range;
    @(posedge i_clk) disable iff (!i_rst_n) level_r <= LEVEL_W'(QUEUE_SLOTS);
  endproperty
  assert property (p_level_range);

  property p_no_pop_empty;
    @(posedge i_clk) disable iff (!i_rst_n) frame_done |-> (level_r != '0);
  endproperty
  assert property (p_no_pop_empty);

  property p_pready_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) o_apb_pready |=> !o_apb_pready;
  endproperty
  assert property (p_pready_pulse);

  property p_pready_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) o_apb_pready |-> (i_apb_psel && i_apb_penable);
  endproperty
  assert property (p_pready_in_access);

  property p_push_time;
    @(posedge i_clk) disable iff (!i_rst_n) (access && push_accept) |-> ##[1:80] push_done;
  endproperty
  assert property (p_push_time);

  // The active descriptor holds from the first pass reset to the frame end
  logic     desc_used_r;
  hy_desc_t desc_last_r;

  always_ff @(posedge i_clk) begin
    desc_used_r <= i_rst_n && (phase inside {PHASE_RESET, PHASE_BIN, PHASE_FLUSH, PHASE_RENDER});
    desc_last_r <= desc_r;
  end

  property p_desc_stable;
    @(posedge i_clk) disable iff (!i_rst_n) desc_used_r |-> desc_r == desc_last_r;
  endproperty
  assert property (p_desc_stable);

  property p_pslverr_with_pready;
    @(posedge i_clk) disable iff (!i_rst_n) o_apb_pslverr |-> o_apb_pready;
  endproperty
  assert property (p_pslverr_with_pready);
`endif

endmodule
