# ============================================================================
# pnr.mk : layout of one block, from synthesis to a routed and finished die
# ============================================================================

PNR_DIR    := $(BUILD)/pnr
PNR_CORES  ?= $(NPROC)
PNR_REPORT := python3 syn/pnr_report.py

# Named blocks: top module, build (large or small), then any parameter of the
# top module given as NAME=VALUE. A unit past 40,000 cells is entered here
# at a reduced size, or as one of its submodules. A block of the large build
# is named by its module alone.

# Arbiter, tile scheduler and control
PNR_TABLE_hy_axi_arbiter          := hy_axi_arbiter large
PNR_TABLE_hy_axi_arbiter_small    := hy_axi_arbiter small
PNR_TABLE_hy_tile_scheduler       := hy_tile_scheduler large RECORDS=16
PNR_TABLE_hy_tile_scheduler_small := hy_tile_scheduler small RECORDS=16
PNR_TABLE_hy_control              := hy_control large RENDER_STATES=8
PNR_TABLE_hy_control_small        := hy_control small RENDER_STATES=8

# Resolve and writeback
PNR_TABLE_hy_resolve_writeback_walk         := hy_resolve_writeback_walk large LAND=1
PNR_TABLE_hy_resolve_writeback_buf          := hy_resolve_writeback_buf large BEAT_FIFO=2
PNR_TABLE_hy_resolve_writeback_bank         := hy_ram_1r1w large WIDTH=128 DEPTH=32
PNR_TABLE_hy_resolve_writeback_reload       := hy_resolve_writeback_reload large
PNR_TABLE_hy_resolve_writeback_wr           := hy_resolve_writeback_wr large
PNR_TABLE_hy_resolve_writeback_fill         := hy_resolve_writeback_fill large
PNR_TABLE_hy_resolve_writeback_walk_small   := hy_resolve_writeback_walk small LAND=1
PNR_TABLE_hy_resolve_writeback_buf_small    := hy_resolve_writeback_buf small
PNR_TABLE_hy_resolve_writeback_reload_small := hy_resolve_writeback_reload small
PNR_TABLE_hy_resolve_writeback_wr_small     := hy_resolve_writeback_wr small
PNR_TABLE_hy_resolve_writeback_fill_small   := hy_resolve_writeback_fill small

# Quad ordering, unit by unit
PNR_TABLE_hy_quad_order_core             := hy_quad_order_core large TAG_COUNT=32
PNR_TABLE_hy_quad_order_reserve          := hy_quad_order_reserve large
PNR_TABLE_hy_quad_order_valid            := hy_quad_order_valid large
PNR_TABLE_hy_quad_order_scoreboard       := hy_ram_1r1w large WIDTH=32 DEPTH=128
PNR_TABLE_hy_quad_order_count            := hy_quad_order_count large
PNR_TABLE_hy_quad_order_core_small       := hy_quad_order_core small TAG_COUNT=64
PNR_TABLE_hy_quad_order_reserve_small    := hy_quad_order_reserve small
PNR_TABLE_hy_quad_order_valid_small      := hy_quad_order_valid small
PNR_TABLE_hy_quad_order_scoreboard_small := hy_ram_1r1w small WIDTH=28 DEPTH=64
PNR_TABLE_hy_quad_order_count_small      := hy_quad_order_count small

# List manager submodules
PNR_TABLE_hy_list_manager_append := hy_list_manager_append large SETS=1 WAYS=2
PNR_TABLE_hy_list_manager_map    := hy_list_manager_map large
PNR_TABLE_hy_list_manager_queue  := hy_list_manager_queue large
PNR_TABLE_hy_list_manager_tags   := hy_list_manager_tags large
PNR_TABLE_hy_list_manager_wr     := hy_list_manager_wr large
PNR_TABLE_hy_list_manager_append_small := hy_list_manager_append small SETS=1 WAYS=2
PNR_TABLE_hy_list_manager_queue_small  := hy_list_manager_queue small
PNR_TABLE_hy_list_manager_wr_small     := hy_list_manager_wr small

# Binner, setup and rasterizer parts
PNR_TABLE_hy_binner_front       := hy_binner_front large
PNR_TABLE_hy_binner_window      := hy_binner_window large
PNR_TABLE_hy_binner_band        := hy_binner_band large
PNR_TABLE_hy_binner_desc        := hy_binner_desc large
PNR_TABLE_hy_binner_walk        := hy_binner_walk large
PNR_TABLE_hy_binner_emit        := hy_binner_emit large
PNR_TABLE_hy_setup_carry        := hy_setup_carry large
PNR_TABLE_hy_setup_recip        := hy_setup_recip large
PNR_TABLE_hy_setup_out          := hy_setup_out large
PNR_TABLE_hy_setup_mul_48x26    := hy_setup_mul large A_W=48 B_W=26
PNR_TABLE_hy_setup_mul_25x22    := hy_setup_mul large A_W=25 B_W=22
PNR_TABLE_hy_raster_walk        := hy_raster_walk large
PNR_TABLE_hy_raster_slots       := hy_raster_slots large SLOTS=4
PNR_TABLE_hy_raster_soff        := hy_raster_soff large
PNR_TABLE_hy_raster_eval        := hy_raster_eval large QUADS=2
PNR_TABLE_hy_raster_lane        := hy_raster_lane large
PNR_TABLE_hy_raster_issue       := hy_raster_issue large DEPTHS=1
PNR_TABLE_hy_raster_depth       := hy_raster_depth large

# Depth-stencil and blend blocks
PNR_TABLE_hy_blend_quad                   := hy_blend_quad large RENDER_STATES=8
PNR_TABLE_hy_blend_pixel                  := hy_blend_pixel large
PNR_TABLE_hy_blend_clear                  := hy_blend_clear large BUFFERS=1
PNR_TABLE_hy_blend_mem                    := hy_blend_mem large BUFFERS=1 LANE_COUNT=1
PNR_TABLE_hy_blend_mem_small              := hy_blend_mem small
PNR_TABLE_hy_depth_stencil_issue          := hy_depth_stencil_issue large LANE_COUNT=1 BUFFERS=1 RENDER_STATES=8
PNR_TABLE_hy_depth_stencil_early          := hy_depth_stencil_early large LANE_COUNT=1 QUEUE_DEPTH=2
PNR_TABLE_hy_depth_stencil_late           := hy_depth_stencil_late large LANE_COUNT=1
PNR_TABLE_hy_depth_stencil_bounds         := hy_depth_stencil_bounds large BUFFERS=1
PNR_TABLE_hy_depth_stencil_mem            := hy_depth_stencil_mem large WR_N=5 BUFFERS=1 LANE_COUNT=1

# Unit top-level logic
PNR_TABLE_hy_setup_flags                := hy_setup_flags large
PNR_TABLE_hy_setup_terms                := hy_setup_terms large
PNR_TABLE_hy_setup_terms_small          := hy_setup_terms small
PNR_TABLE_hy_setup_mul_22x22            := hy_setup_mul large A_W=22 B_W=22
PNR_TABLE_hy_list_manager_control       := hy_list_manager_control large
PNR_TABLE_hy_binner_stream              := hy_binner_stream large
PNR_TABLE_hy_raster_block_queue         := hy_fifo large WIDTH=25 DEPTH=8
PNR_TABLE_hy_raster_block_queue_small   := hy_fifo small WIDTH=23 DEPTH=8
PNR_TABLE_hy_resolve_writeback_merge    := hy_resolve_writeback_merge large

# Utilization of the standard cells in the core, where a block's wide ports
# or dense wiring leave detailed routing with violations at the default of
# syn/config.mk. PNR_UTIL on the command line overrides it.
PNR_UTIL_hy_quad_order_valid         := 35
PNR_UTIL_hy_raster_lane              := 35
PNR_UTIL_hy_list_manager_queue       := 35
PNR_UTIL_hy_list_manager_queue_small := 35

# Clock tree arguments of a block whose macros would otherwise share leaf
# buffers. With four macro clock pins on a leaf, the wire to them put the
# macros' clock about 165 ps behind the flops' at the fast corner, which left
# more hold violations at the macro inputs than repair may buffer. Clusters
# of two sinks give each macro (its read and write clock pins) its own leaf.
PNR_CTS_hy_depth_stencil_mem := -sink_clustering_enable -repair_clock_nets \
  -macro_clustering_size 2 -macro_clustering_max_diameter 5

PNR_BLOCKS := $(sort $(patsubst PNR_TABLE_%,%,$(filter PNR_TABLE_%,$(.VARIABLES))))

# A block that is not named takes PNR_MODULE, PNR_BUILD and PNR_PARAMS
pnr_entry  = $(or $(PNR_TABLE_$(PNR_BLOCK)),$(if $(PNR_MODULE),$(PNR_MODULE) $(or $(PNR_BUILD),large) $(PNR_PARAMS)))
pnr_module = $(word 1,$(pnr_entry))
pnr_build  = $(word 2,$(pnr_entry))
pnr_params = $(subst =, ,$(wordlist 3,$(words $(pnr_entry)),$(pnr_entry)))
pnr_out    = $(PNR_DIR)/$(PNR_BLOCK)
pnr_util   = $(or $(PNR_UTIL),$(PNR_UTIL_$(PNR_BLOCK)))
pnr_cts    = $(strip $(PNR_CTS_$(PNR_BLOCK)))

# The flow of synth.mk with this block's parameters and utilization. Synthesis
# runs on one core, as in synth.mk, and the layout steps on PNR_CORES.
pnr_flow   = $(call SYN_FLOW,$(pnr_module),$(pnr_build),$(pnr_out),HY_PARAMS="$(pnr_params)" \
  $(if $(pnr_util),HY_UTIL=$(pnr_util)) $(if $(pnr_cts),CTS_ARGS="$(pnr_cts)") NUM_CORES=$(1)) $(2)

.PHONY: pnr pnr-report pnr-blocks lint-blocks

# Always from an empty folder, because the flow does not track changes to
# the configuration
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	@[[ "$(PNR_BLOCK)" =~ ^[A-Za-z0-9_-]+$$ && -n "$(pnr_entry)" ]] || \
	  { echo "pnr: set PNR_BLOCK to one of $(PNR_BLOCKS), or also PNR_MODULE" >&2; exit 1; }
	@rm -rf $(pnr_out) && mkdir -p $(pnr_out) && $(call syn_commit,$(pnr_out)) && \
	  echo "$(PNR_BLOCK): $(pnr_entry)$(if $(pnr_util), utilization $(pnr_util)%)" | tee $(pnr_out)/block.txt
	@( set -o pipefail; $(call pnr_flow,1,synth) 2>&1 | $(SYN_STAMP) > $(pnr_out)/synth.log ) || \
	  { tail -40 $(pnr_out)/synth.log; false; }
	@( set -o pipefail; $(call pnr_flow,$(PNR_CORES),finish) 2>&1 | $(SYN_STAMP) > $(pnr_out)/pnr.log ) || \
	  { tail -40 $(pnr_out)/pnr.log; false; }
	@set -o pipefail; $(PNR_REPORT) $(pnr_out) | tee $(pnr_out)/row.txt

# The row of a finished block again, without running the flow
pnr-report:
	@$(PNR_REPORT) --header $(PNR_DIR)/$(PNR_BLOCK)

pnr-blocks:
	@$(foreach b,$(PNR_BLOCKS),echo "$(b): $(PNR_TABLE_$(b))";)

# Every named block elaborates at its own parameters. slang accepts a -G
# name that the module lacks, so each name must also be declared as a
# parameter in the module's file.
lint-blocks:
	@$(foreach b,$(PNR_BLOCKS),$(call pnr_lint,$(PNR_TABLE_$(b))) || exit 1;)

pnr_lint = $(SLANG) -f rtl/hy_$(word 2,$(1)).f --top $(word 1,$(1)) \
  $(addprefix -G ,$(wordlist 3,$(words $(1)),$(1))) -q && \
  for name in $(foreach p,$(wordlist 3,$(words $(1)),$(1)),$(firstword $(subst =, ,$(p)))); do \
    grep -Eq "^\s*parameter\b.*\b$$name\b" rtl/$(word 1,$(1)).sv || \
      { echo "lint-blocks: $(word 1,$(1)) has no parameter $$name" >&2; exit 1; }; done
