# ---------------------------------------------------------------------------
# units.mk : unit builds of the layout configuration
# ---------------------------------------------------------------------------
# Read by config.mk and by the Makefile, so synthesis, layout and the
# equivalence proof of a unit build the same design.

# ===========================================================================
# Units in layout order
# ===========================================================================
# Smallest first. A unit above 40,000 cells is laid out at a reduced size.
PNR_UNITS = tmg_regs \
            tmg_err \
            tmg_llr_store \
            tmg_dma \
            tmg_ratercv \
            tmg_uci_enc \
            tmg_bsched \
            tmg_codecon \
            tmg_cmd \
            tmg_bp \
            tmg_scl

# Instances of the units in tmg_top, each INSTANCE:UNIT, for the check of
# the paths between them
PNR_INSTANCES = u_regs:tmg_regs \
                u_err:tmg_err \
                u_llr_store:tmg_llr_store \
                u_dma:tmg_dma \
                u_ratercv:tmg_ratercv \
                u_uci_enc:tmg_uci_enc \
                u_bsched:tmg_bsched \
                u_codecon:tmg_codecon \
                u_cmd:tmg_cmd \
                u_bp:tmg_bp \
                u_scl:tmg_scl \
                u_scl1:tmg_scl

# ===========================================================================
# Reduced builds
# ===========================================================================
# Macros of tmg_defs.vh, given to every step of the unit's build. The BP
# engine keeps a quarter of its elements and codes up to N = 128, and the SCL
# engine two paths and codes up to N = 128.
UNIT_DEFINES_tmg_bp  = TMG_BP_PES=32 TMG_LOG2N_MAX_DEC=7
UNIT_DEFINES_tmg_scl = TMG_LIST_MAX=2 TMG_LOG2N_MAX_DEC=7

# Parameter overrides of a unit's top, NAME=VALUE. The command processor
# keeps its 48-entry outcome cache, so the fakeram7_64x256 macro stays in
# the layout, and shrinks its reorder buffers, group table and scan reads.
UNIT_PARAMETERS_tmg_cmd = HP_ROB_DEPTH=4 NP_ROB_DEPTH=2 OCC_ENTRIES=4 SCAN_READS=2

# ===========================================================================
# Floorplan per unit
# ===========================================================================
# The fakeram_256x128 macro is 84 um tall, so the store alone gets a core
# spread wide enough to hold it.
UNIT_UTILIZATION_tmg_llr_store = 20

# At 45 % the router left 472 violations in the DMA engine, and at 35 and
# 30 % it still left 244 and 75 faults, spacing and end-of-line faults on M4
# lined up in narrow columns; at 25 % it routes clean.
UNIT_UTILIZATION_tmg_dma       = 25
