# OpenROAD flow configuration for one um_link instance on IHP SG13G2

export DESIGN_NAME = um_link
export DESIGN_NICKNAME = um_link
export PLATFORM = ihp-sg13g2

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
PROJECT_DIR := $(abspath $(SYN_DIR)/..)

# Sources
# The file list holds one path per line, relative to the list itself, as
# Verilator and slang read it with -F.
UM_FILELIST ?= $(PROJECT_DIR)/rtl/um_link.f
ifeq ($(wildcard $(UM_FILELIST)),)
  $(error file list $(UM_FILELIST) not found)
endif
UM_FILELIST_DIR := $(patsubst %/,%,$(dir $(abspath $(UM_FILELIST))))
UM_SOURCES := $(shell awk '!/^[[:space:]]*($$|\/\/|\#)/ {print $$1}' $(UM_FILELIST))
ifneq ($(filter -% +%,$(UM_SOURCES)),)
  $(error $(UM_FILELIST) holds options, only source paths are supported)
endif
export VERILOG_FILES = $(foreach file,$(UM_SOURCES),$(if $(filter /%,$(file)),$(file),$(abspath $(UM_FILELIST_DIR)/$(file))))
export VERILOG_DEFINES = -D UM_SRAM_MACROS
export SDC_FILE = $(SYN_DIR)/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# In the whole block the units keep their hierarchy and everything below a
# unit is flattened into it, which gives per-unit results. A unit laid out
# alone (UM_UNIT) is synthesized from the same sources with itself as the top
# and is flattened whole.
UM_UNITS = um_msg_packer um_sequencer um_tx_lanes um_rx_aligner um_fec_decoder \
  um_rx_checker um_replay um_hold_buffer um_msg_unpacker um_link_manager um_registers
UM_UNIT ?=
# The message-port crossings run on clk and eight port clocks, which their own SDC adds
ifeq ($(UM_UNIT),um_port_crossings)
  export SDC_FILE = $(SYN_DIR)/port_clocks.sdc
endif
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/canonicalize.tcl
export SYNTH_HIERARCHICAL = 1
ifeq ($(UM_UNIT),)
  export SYNTH_KEEP_MODULES = $(UM_UNITS)
else
  # The flow passes VERILOG_DEFINES to slang as they are, so this is where a
  # unit's interface ports are let through as the ports of a top module.
  export VERILOG_DEFINES += --allow-toplevel-iface-ports
endif
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000

# The flow counts constant tables as memories. The largest are the receive CRC
# fix-up tables (256 x 64 bits), which become logic, so the limit is raised to
# their size. make synth checks separately that no writable array is larger
# than 4,096 bits.
export SYNTH_MEMORY_MAX_BITS = 16384
export TMPDIR = /tmp

# SRAM macros
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_2P_256x32_c2_bm_bist
export ADDITIONAL_LEFS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)

# Corners
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# Setup margin
# Timing repair stops at zero slack by default, and the units below were left
# with 0.09 to 0.58 ns after global route (one at -0.002), which detailed
# routing takes back. Their repair after clock tree synthesis and after global
# route aims at 0.5 ns instead. The registers, lane and link manager units
# were routed and checked without it and keep the default.
ifneq ($(filter $(UM_UNIT),um_msg_packer um_sequencer um_fec_decoder um_rx_checker \
  um_replay um_hold_buffer um_msg_unpacker),)
  export SETUP_SLACK_MARGIN = 0.5
endif

# Layout
# The whole design is far past the 40,000 cells that route in a session, so
# make pnr lays out one unit at a time (UM_UNIT), each synthesized from its
# own sources, with this configuration and the same SDC for every unit. The
# whole design (no UM_UNIT) goes through global placement only.
ifneq ($(UM_UNIT),)
  export DESIGN_NAME = $(UM_UNIT)
  export DESIGN_NICKNAME = $(UM_UNIT)
endif

# Clock uncertainty and port reference from clock tree synthesis on
export PRE_CTS_TCL = $(SYN_DIR)/cts_constraints.tcl

export PDN_TCL = $(SYN_DIR)/pdn.tcl
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/macro_place.tcl

# Macro channels
# The routing channel below each macro, in um, for the units with macros. A
# unit's own layout and the whole instance both take it from here.
UM_MACRO_CHANNEL_um_replay = 120
UM_MACRO_CHANNEL_um_hold_buffer = 90
UM_MACRO_CHANNEL_um_msg_unpacker = 110
export UM_MACRO_CHANNEL = $(or $(UM_MACRO_CHANNEL_$(UM_UNIT)),60)
export PLACE_DENSITY = 0.60
export TNS_END_PERCENT = 100

# A few cells that the global router leaves overflowing are left to the
# detailed router, whose DRC count make pnr checks.
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 \
  -allow_congestion -verbose

# I/O pins on the top and bottom edges only, except for the two small units
# whose ports outnumber their cells. On a die of about 580 um their pins
# filled both edges and the detailed router was left with thousands of
# violations beside them, so they use all four edges.
ifneq ($(filter $(UM_UNIT),um_tx_lanes um_registers),)
  export PLACE_PINS_ARGS =
else
  export PLACE_PINS_ARGS = -exclude left:* -exclude right:*
endif

# Pin access in the dense units
# The first detailed routing pass of these units left thousands of Metal2
# shorts and spacing violations, in the registers over small many-input cells
# (nand4, nor4, a22oi, a221oi) and none at the I/O pins, while global routing
# had filled less than a third of Metal2 and left Metal4 and Metal5 almost
# empty. A free site beside every cell keeps Metal2 tracks open above the
# Metal1 pins, and the global router gets half of each layer (the flow's
# default) instead of the 95% of the platform's fastroute.tcl, so that it
# moves trunks off Metal2. The packer and receive checker left 103,971 and
# 59,029 violations after their first pass and took 15 and 6 passes to clear
# them, longer than a layout may run, so they get the same treatment. So does
# the FEC decoder, whose first pass at 40% took 93 minutes and left 53,555,
# 44,295 of them Metal2 shorts and spacing violations, and so does the
# unpacker, whose first pass on its fixed die took 50 minutes and left
# 121,531, 94,709 of them Metal2 shorts and spacing, with global routing at
# 25% of Metal2 and no overflow.
ifneq ($(filter $(UM_UNIT),um_tx_lanes um_rx_aligner um_registers um_msg_packer \
  um_rx_checker um_fec_decoder um_msg_unpacker),)
  export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
  export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1
  export FASTROUTE_TCL =
  export ROUTING_LAYER_ADJUSTMENT = 0.5
endif

# Units with SRAM macros get a fixed die around their macro columns
ifeq ($(UM_UNIT),um_replay)
  # The check bits take a ninth macro, so the macros split into two columns
  # of five and four at a quarter and three quarters of the core width. That
  # leaves 148 um of logic outside each column and 296 um between them.
  export DIE_AREA = 0 0 2200 1500
  export CORE_AREA = 20 20 2180 1480
  # The retry buffer macros have 64-bit ports, twice the nets per channel of
  # the others. With 60 um channels and Metal5 as the top routing layer the
  # global router could not clear the overflow over and beside the column,
  # and two attempts at 80 um with TopMetal1 still left overflow after the
  # extra congestion iterations. The channels are 120 um (above), so the
  # columns end about 1,200 um up the core with about 260 um above them.
  export MAX_ROUTING_LAYER = TopMetal1
  # The detailed router's last violations sat over the check-bit macro, as
  # Metal4 shorts between signal nets and the macro's supply pins, which leave
  # gaps of 0.26 um on that layer. Signals are kept off Metal4 over every macro
  # from global route on and cross the macros on Metal5 and TopMetal1.
  export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/macro_route_blockage.tcl
else ifeq ($(UM_UNIT),um_hold_buffer)
  # The check bits take a ninth macro, so the macros split into two columns
  # of five and four at a quarter and three quarters of the core width. The
  # die is widened for them and lowered to the height of five, which leaves
  # 138 um of logic outside each column and 277 um between them.
  export DIE_AREA = 0 0 2000 1400
  export CORE_AREA = 20 20 1980 1380
  # The global route on 60 um channels left 7 overflows in the channel under
  # the second macro of the right column, and the repair after it ended in
  # GRT-0232, so the channels are 90 um (above). The columns then end about
  # 1,140 um up the core.
else ifeq ($(UM_UNIT),um_msg_unpacker)
  export DIE_AREA = 0 0 2700 2700
  export CORE_AREA = 20 20 2680 2680
  # The same two-port macros as the hold buffer, ten to a column. With 80 um
  # channels the global router left 212 overflows over and between the top
  # macros of the right column, so the channels are 110 um (above, the widest
  # that fits ten macros in the core height), Metal5 is no longer the top
  # routing layer, as in the retry buffer, and no pins sit on the bottom edge
  # under the two columns (centred at 685 and 2015 um, 703 um wide), whose
  # nets would otherwise climb through the channels.
  export MAX_ROUTING_LAYER = TopMetal1
  export PLACE_PINS_ARGS = -exclude left:* -exclude right:* -exclude bottom:330-1040 \
    -exclude bottom:1660-2370
  # With the padding, half of every layer left the global router about 1,900
  # overflows, most of them horizontal, along the channels and over the
  # columns, and each round of its congestion iterations ended there. Only
  # Metal2 keeps the dense units' share.
  export FASTROUTE_TCL = $(SYN_DIR)/fastroute_unpacker.tcl
  export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/global_route_unpacker.tcl
  # The incremental global routes after the repair steps allow no overflow.
  # The last overflows were still falling when 30 congestion iterations
  # ended (20, 17, 12), so the unpacker gets 60.
  export GLOBAL_ROUTE_ARGS = -congestion_iterations 60 -congestion_report_iter_step 5 \
    -allow_congestion -verbose
  # Before placement the wire-load model puts the nets that fan out to all
  # nineteen macros at -38 ns, and the floorplan's setup repair, which may not
  # buffer, ran over 900 passes without gain. We only remove the synthesis
  # buffers there and leave the buffering to placement, as for the whole
  # instance.
  export REMOVE_ABC_BUFFERS = 1
else ifeq ($(UM_UNIT),)
  # About 4.8 mm2 of cells once the synthesis buffers are removed (5.1 mm2
  # after placement) and 3.15 mm2 of macros. The cells take about 40% of the
  # core beside the macros, which leaves room under the 0.60 placement
  # density for the buffers that timing-driven placement adds.
  # The retry buffer's ninth macro gives it a second column, so six columns
  # of macros up to 784 um wide share the core width, which needs about 860 um
  # per column.
  export DIE_AREA = 0 0 5200 3800
  export CORE_AREA = 20 20 5180 3780
  # Each unit's columns keep the channel of its own layout, and the top
  # routing layer is that of the retry buffer and unpacker.
  export UM_MACRO_GROUPS = u_replay $(UM_MACRO_CHANNEL_um_replay) \
    u_hold_buffer $(UM_MACRO_CHANNEL_um_hold_buffer) \
    u_msg_unpacker $(UM_MACRO_CHANNEL_um_msg_unpacker)
  export MAX_ROUTING_LAYER = TopMetal1
  # The floorplan step would otherwise repair setup on the unplaced netlist
  # with wire-load delays. Thousands of endpoints fail there by several ns,
  # and every repair pass retimes about 400,000 cells, which takes hours. We
  # only remove the synthesis buffers, as global placement does anyway, and
  # leave the buffering to timing-driven placement.
  export REMOVE_ABC_BUFFERS = 1
  # The whole instance is not routed, so placement skips the routability
  # passes, which re-run the placement from a snapshot several times.
  export GPL_ROUTABILITY_DRIVEN = 0
else ifeq ($(UM_UNIT),um_port_crossings)
  # About 6,000 pins, 2,350 of them on the message ports, need all four edges. Each port's
  # pins form one group, inputs on the bottom and outputs on the top edge in port order.
  export CORE_UTILIZATION = 40
  export CORE_ASPECT_RATIO = 1
  export PLACE_PINS_ARGS =
  export IO_CONSTRAINTS = $(SYN_DIR)/port_pins.tcl
else ifneq ($(filter $(UM_UNIT),um_rx_aligner um_msg_packer um_rx_checker um_fec_decoder),)
  # The first attempt at 40% left 27,760 violations after the first detailed
  # routing pass of the aligner, so it gets a larger die, and so do the three
  # units that take the cell padding with it. A free site either side of every
  # cell would otherwise fill about half of the core at 40%.
  export CORE_UTILIZATION = 30
  export CORE_ASPECT_RATIO = 1
else
  export CORE_UTILIZATION = 40
  export CORE_ASPECT_RATIO = 1
endif
