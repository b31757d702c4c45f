# Kawau-GBDT ORFS configuration

# scripts/orfs.sh sets KW_ROOT, KW_UNIT, KW_BUILD and KW_SOURCES. A unit arrives
# as a netlist of its elaborated instance, because its ports are structs of kw_top.
export PLATFORM = asap7
export DESIGN_NAME = $(KW_UNIT)
export DESIGN_NICKNAME = $(KW_UNIT)
export VERILOG_FILES = $(KW_SOURCES)
export VERILOG_INCLUDE_DIRS = $(KW_ROOT)/rtl
export VERILOG_DEFINES = -D KW_RAM_MACRO -D KW_BUILD=$(KW_BUILD)
# ORFS passes SDC_FILE to synthesis only, so the scripts of later stages read KW_SDC_FILE.
export KW_SDC_FILE = $(KW_ROOT)/syn/kw.sdc
export SDC_FILE = $(KW_SDC_FILE)

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --unroll-limit 100000
export SYNTH_ARGS = -noabc

# scripts/orfs.sh sets KW_HIERARCHICAL when the unit keeps per-tree or per-group blocks, which are
# then synthesized as modules of their own. The netlist is read with the Yosys Verilog reader,
# because slang gives every instance its own copy of the module and the copies are mapped one by
# one.
ifeq ($(KW_HIERARCHICAL),1)
export SYNTH_HIERARCHICAL = 1
export SYNTH_HDL_FRONTEND :=
endif
export ADDER_MAP_FILE :=

# kw_node pads the bins of its features to 32 feature codes with zeros, which enter the kept
# kw_node_tree through its ports. Mapped without those constants, about half of the unit's cells
# selected and compared constant bins, fed from tie cells. Timing sees such nets as constant and
# repair_design skips a constant driver, which left 2,249 pins over the slew limit after placement.
# Constants are therefore propagated into the kept blocks of kw_node before mapping.
KW_OPT_HIER_kw_node = 1
export SYNTH_OPT_HIER = $(KW_OPT_HIER_$(KW_UNIT))

# RAM tiles
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(KW_ROOT)/syn/pnr/macros.tcl
# Each column of tiles has a routing channel on its pin side, 10 um wide by default. In kw_state
# detailed routing found no path for 19 nets, clock and RAM data among them, all in the 4 um next
# to the pins of one column of four state RAM tiles (about 800 M4 pins on one edge), so its
# channels are 20 um wide. The grid of five columns still fits its core.
KW_CHANNEL_kw_state = 20
export KW_MACRO_CHANNEL ?= $(or $(KW_CHANNEL_$(KW_UNIT)),10)

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# A unit with many ports for its cells gets a lower utilization, so that its die edge holds every
# pin at the placer's spacing of two tracks (about nine pins per micron of perimeter).
KW_UTILIZATION_kw_msgsplit = 20
KW_UTILIZATION_kw_ctx = 20
KW_UTILIZATION_kw_ingress = 25
# kw_state is laid out at KW_CFG_PNR_STATE, where its cells take about 5,750 um2 and its eight RAM
# tiles stand in columns of four (140 um), so the core is sized by the tiles, not by the cells.
KW_UTILIZATION_kw_state = 25
# kw_arbiter is laid out at KW_CFG_PNR_ARBITER, where its twelve RAM tiles stand in columns of four
# (140 um), taller than the core of its cells at 40%.
KW_UTILIZATION_kw_arbiter = 35
# kw_instcam and kw_extract did not finish detailed routing at 40% and a density of 0.60, with 813
# and 1,627 violations left after more than three hours and no overflow at global route. Global
# route filled every allowed M2 track in 6 to 9% of their gcells. Both units get a lower
# utilization and density, and global route derates every layer by 0.40, to leave the detailed
# router spare tracks. The wiring comes from the logic: in kw_instcam the commit key, lookup key
# and key readback buses cross the whole entry array (two thirds of the wire), and in kw_extract
# the E3 field gather from the 32-byte window takes half of it.
KW_UTILIZATION_kw_instcam = 25
KW_UTILIZATION_kw_extract = 25
KW_DENSITY_kw_instcam = 0.45
KW_DENSITY_kw_extract = 0.45
KW_ADJUSTMENT_kw_instcam = 0.40
KW_ADJUSTMENT_kw_extract = 0.40
export CORE_UTILIZATION ?= $(or $(KW_UTILIZATION_$(KW_UNIT)),40)
export PLACE_DENSITY ?= $(or $(KW_DENSITY_$(KW_UNIT)),0.60)
export KW_LAYER_ADJUSTMENT ?= $(or $(KW_ADJUSTMENT_$(KW_UNIT)),0.25)
export FASTROUTE_TCL = $(KW_ROOT)/syn/pnr/fastroute.tcl

# Timing repair
export TNS_END_PERCENT = 100
export SETUP_SLACK_MARGIN ?= 20
# kw_state repairs hold to zero slack. After clock tree synthesis about 4,000 of its endpoints are
# within 10 ps of hold at the fast corner, and the repair visits each of them once per pass, so the
# port paths that need a second pass were still at -35.7 ps after 16 minutes, halfway through the
# first pass. At zero the first pass has about 1,000 endpoints and takes about 6 minutes.
KW_HOLD_MARGIN_kw_state = 0
export HOLD_SLACK_MARGIN ?= $(or $(KW_HOLD_MARGIN_$(KW_UNIT)),10)
export PRE_CTS_TCL = $(KW_ROOT)/syn/pnr/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(KW_ROOT)/syn/pnr/repair.tcl
export POST_GLOBAL_ROUTE_TCL = $(KW_ROOT)/syn/pnr/post_grt.tcl
# A layout that ends global route with negative hold is repaired to 10 ps. The extracted parasitics
# of sign-off take up to 15 ps of that at the fast corner, which kw_state lost on paths into its RAM
# tiles and from ram_read_i (-5.0 ps after a check that left +8.0 ps), so kw_state is repaired
# whenever it is under 20 ps, to 30 ps. A floor of 15 ps on kw_ingress added 3,500 hold buffers to
# its 2,523 port paths and stopped global route on congestion, so the other units keep a floor of 0.
KW_POST_GRT_HOLD_FLOOR_kw_state = 20
KW_POST_GRT_HOLD_MARGIN_kw_state = 30
# kw_arbiter writes each line's beat from its port straight into the RAM tiles of its buffer, and
# lost hold on those paths to the extracted parasitics in the same way (-12.1 ps at the fast
# corner on wdata_in of one tile), so it is repaired like kw_state.
KW_POST_GRT_HOLD_FLOOR_kw_arbiter = 20
KW_POST_GRT_HOLD_MARGIN_kw_arbiter = 30
KW_POST_GRT_HOLD_FLOOR_kw_node = 15
KW_POST_GRT_HOLD_MARGIN_kw_node = 25
export KW_POST_GRT_HOLD_FLOOR ?= $(or $(KW_POST_GRT_HOLD_FLOOR_$(KW_UNIT)),0)
export KW_POST_GRT_HOLD_MARGIN ?= $(or $(KW_POST_GRT_HOLD_MARGIN_$(KW_UNIT)),10)
# kw_extract met hold at global route with 10 ps on its field outputs, a flop, an inverter and the
# port buffer, and lost 15 ps of it at the fast corner to the extracted parasitics, which left
# -5.2 ps at sign-off, and kw_node missed by 0.3 ps on readback_o[36] in the same way. After global
# route the output ports of every unit are repaired once more with a minimum output delay 25 ps
# below that of syn/kw.sdc. Only the repair sees that; the constraints of syn/kw.sdc are read again
# after it, and sign-off reads them too.
export KW_PORT_HOLD_MARGIN ?= 25
