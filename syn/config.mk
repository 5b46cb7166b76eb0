# =============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# =============================================================================
export PLATFORM        = asap7
export DESIGN_NAME    ?= ptd_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

PTD_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
PTD_FILES := $(shell sed -n 's|^rtl/|$(PTD_ROOT)/rtl/|p' $(PTD_ROOT)/rtl/ptd_default.f)

# Units with interface ports are laid out through their flat-port wrappers
export VERILOG_FILES   = $(PTD_FILES) \
                         $(PTD_ROOT)/rtl/asap7/ptd_ram_sp_asap7.sv \
                         $(PTD_ROOT)/rtl/asap7/ptd_ram_1r1w_asap7.sv \
                         $(wildcard $(PTD_ROOT)/syn/ptd_*_flat.sv)
export VERILOG_DEFINES = -DPTD_ASAP7_MACROS
export SDC_FILE        = $(PTD_ROOT)/syn/constraint.sdc
export PTD_BUDGET      = $(wildcard $(PTD_ROOT)/syn/budget/$(DESIGN_NAME).tcl)

# =============================================================================
# Synthesis
# =============================================================================
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Flops with a separate reset gate, so that the netlist leaves reset with
# known state in a simulation from X
export DFF_MAP_FILE       = $(PTD_ROOT)/syn/dff_map.v

# The whole top keeps its hierarchy for the per-unit breakdown
ifeq ($(DESIGN_NAME),ptd_top)
export SYNTH_HIERARCHICAL = 1
endif

# =============================================================================
# Corners and macros
# =============================================================================
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

PTD_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x34 \
             fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS  = $(foreach m,$(PTD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(PTD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 5 5

# =============================================================================
# Layout pieces
# =============================================================================
# A body piece is its unit without the sub-units laid out in other pieces. They
# are cut out after elaboration, and their connections become ports.
PTD_CUT_ptd_derm_body_flat    = u_derm.u_in_bytes u_derm.g_harq_rd.u_harq_bytes u_derm.u_expand \
                                u_derm.g_wb.u_wb
PTD_CUT_ptd_dma_body_flat     = $(foreach e,rd wr,$(foreach c,0 1 2 3 4,u_dma.u_$(e).g_client[$(c)].u_client))
PTD_CUT_ptd_encoder_body_flat = u_encoder.u_core u_encoder.u_cbuf u_encoder.u_rate_match \
                                u_encoder.u_write
PTD_CUT_ptd_enc_core_flat     = $(foreach p,0 1,u_core.u_lanes.g_seen[$(p)].u_seen)
PTD_CUT_ptd_agu_body_flat     = u_agu.g_table.u_table
PTD_CUT_ptd_siso_array_flat   = $(foreach w,0 1 2 3 4 5 6 7,u_siso_array.g_engine[$(w)].u_engine \
                                  u_siso_array.g_engine[$(w)].u_rowbuf) u_siso_array.u_pool
ifneq ($(PTD_CUT_$(DESIGN_NAME)),)
export PTD_CUT                = $(PTD_CUT_$(DESIGN_NAME))
export SYNTH_CANONICALIZE_TCL = $(PTD_ROOT)/syn/cut.tcl
endif

# =============================================================================
# Clock-tree synthesis
# =============================================================================
# Timing repair of this stage runs in the hook, after the virtual clock of
# the port delays has taken the insertion delay of the built tree
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(PTD_ROOT)/syn/cts_latency.tcl

# =============================================================================
# Floorplan
# =============================================================================
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.55

# Pieces with several thousand ports take a pin on every track of M4 and M5
# (the placer's default is every second track), and most of them sit at 30 %
# utilization rather than in a large empty die. Detailed routing memory follows
# the die area as well as the cell count: the derm body at 15 % needed more
# than 10 GB for 19,404 cells, and the channel store on its 555 um die passed
# 19 GB in the first iteration on one thread as on three.
PTD_PIN_DENSE_UNITS = ptd_dma_body_flat ptd_derm_body_flat ptd_perm_net_flat ptd_siso_array_flat \
                      ptd_ext_banks_flat ptd_ext_sets_flat ptd_llr_store_flat ptd_agu_body_flat \
                      ptd_array_pool
PTD_COMPACT_UNITS   = ptd_dma_body_flat ptd_derm_body_flat ptd_perm_net_flat ptd_llr_store_flat \
                      ptd_siso_array_flat
ifneq ($(filter $(DESIGN_NAME),$(PTD_PIN_DENSE_UNITS)),)
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks
endif
ifneq ($(filter $(DESIGN_NAME),$(PTD_COMPACT_UNITS)),)
export CORE_UTILIZATION = 30
endif

# The register-file pieces hold 96 and 176 small macros. With the default halo
# the halos alone took most of the die, and the macro placer failed (no room
# for the cells in the table RAM at 40 %, no annealing solution for the
# extrinsic store at 30 %). The table RAM takes a 2 um halo.
# The macro placer packed the table RAM two halo widths apart, and detailed
# placement in clock-tree synthesis then found no free site for a clock buffer
# at the crossing of four macros. Its macros are placed by hand in facing
# column pairs with a 14 um channel for the row muxes and the clock leaves.
ifeq ($(DESIGN_NAME),ptd_agu_table_flat)
export MACRO_PLACE_HALO    = 2 2
export MACRO_PLACEMENT_TCL = $(PTD_ROOT)/syn/ptd_agu_table_macros.tcl
endif

# The extrinsic store is laid out as its sub-banks and its output sets,
# because the whole store did not fit the detailed router in 24 GB. As one
# piece, the macro placer left it with 97 cells it could not legalize at 25 %,
# and at 22 % with a clock tree 310 ps wide over its flops. The macros of both
# pieces are placed by hand in facing column pairs, and the core must be wide
# enough for 8 of them side by side (214 um). Each macro takes its own leaf of
# the clock tree. A default leaf buffer drove four clock pins of 25 fF each
# and took about 170 ps at the fast corner, so the writes from flops into
# those macros failed hold.
PTD_EXT_UNITS = ptd_ext_banks_flat ptd_ext_sets_flat
ifneq ($(filter $(DESIGN_NAME),$(PTD_EXT_UNITS)),)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets \
                  -macro_clustering_size 2 -macro_clustering_max_diameter 20
endif

# The banks piece places 5,472 tie cells at its macro pins, 83 % of its
# movable cells. Their small size sets a bin of 0.47 um in global placement,
# whose overflow then stalled at 0.15 until it diverged (GPL-0305), so every
# cell is padded by two sites on each side for global placement only. The
# core is then shrunk to a wide strip 1.7 um larger than the macro block on
# each side, because its logic sits in the channels.
ifeq ($(DESIGN_NAME),ptd_ext_banks_flat)
export MACRO_PLACEMENT_TCL                = $(PTD_ROOT)/syn/ptd_ext_banks_macros.tcl
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CORE_UTILIZATION                   = 60
export CORE_ASPECT_RATIO                  = 0.48
endif

# The sets piece at 27 % had a square die of 260 um, and global routing used
# 12 % of its resources. Its core is shrunk to leave about 8 um beside and
# 13 um above and below the macro block, with the same zero overflow. Hold
# repair keeps a margin, because the soft-output ports were left 2.6 ps short
# at the fast corner after global routing without it.
ifeq ($(DESIGN_NAME),ptd_ext_sets_flat)
export MACRO_PLACEMENT_TCL = $(PTD_ROOT)/syn/ptd_ext_sets_macros.tcl
export CORE_UTILIZATION    = 45
export CORE_ASPECT_RATIO   = 0.75
export HOLD_SLACK_MARGIN   = 10
endif

# The channel store is nearly all macro area with a few thousand cells along
# 256-bit buses. Routability-driven placement keeps inflating those cells and
# its overflow stalls near 0.4, so this unit is placed without it and global
# routing judges the congestion.
ifeq ($(DESIGN_NAME),ptd_llr_store_flat)
export GPL_ROUTABILITY_DRIVEN = 0
# Its macros are placed by hand, the two halves of each bank facing across a
# channel. The macro placer took more than 6 minutes for them on a loaded
# machine, and with this placement global routing has no overflow.
export MACRO_PLACEMENT_TCL    = $(PTD_ROOT)/syn/ptd_llr_store_macros.tcl
# The core is shrunk from a square of 393 um to a column with about 5 um beside
# and 6 um above and below the macro block, which brings the read-back mux and
# the load address paths within their budgets. The tail ports take one place
# on the left edge, because with ports on both edges the tail registers spread
# over the whole width and the decode tail failed its budget by 135 ps.
export CORE_UTILIZATION       = 52
export CORE_ASPECT_RATIO      = 1.63
endif

# Hold repair works at the slow corner. The DMA write clients then failed hold
# at the fast corner by 7.9 ps, so their repair keeps a margin.
ifeq ($(DESIGN_NAME),ptd_dma_wr_clients_flat)
export HOLD_SLACK_MARGIN = 20
endif
