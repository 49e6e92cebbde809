# Porgy-LLC slice synthesis

export PLATFORM = asap7
export DESIGN_NAME ?= plc_slice
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

PLC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
PLC_FILE_LIST ?= rtl/plc_slice.f

# Expand the file list
# Entries are relative to the repository root, and nested lists are read in place. The
# flow expands every variable once with no arguments, so an empty list is skipped.
plc_path = $(if $(filter /%,$(1)),$(1),$(PLC_ROOT)/$(1))
plc_expand = $(if $(1),$(if $(wildcard $(call plc_path,$(1))),,$(error file list $(1) not found))$(foreach entry,$(shell sed -e 's|//.*||' -e 's|^-f[[:space:]]*|@|' $(call plc_path,$(1))),$(if $(filter @%,$(entry)),$(call plc_expand,$(patsubst @%,%,$(entry))),$(entry))))
plc_unique = $(if $(1),$(firstword $(1)) $(call plc_unique,$(filter-out $(firstword $(1)),$(1))))

PLC_ENTRIES := $(call plc_unique,$(call plc_expand,$(PLC_FILE_LIST)))

export VERILOG_FILES = $(foreach file,$(filter-out +%,$(PLC_ENTRIES)),$(call plc_path,$(file)))
export VERILOG_INCLUDE_DIRS = $(foreach dir,$(patsubst +incdir+%,%,$(filter +incdir+%,$(PLC_ENTRIES))),$(call plc_path,$(dir)))
export SDC_FILE = $(PLC_ROOT)/syn/constraint.sdc

# Geometry
# PLC_SETS, PLC_TAGS and PLC_SB_LINES choose a build option, and VERILOG_DEFINES overrides them.
PLC_GEOMETRY = $(foreach name,PLC_SETS PLC_TAGS PLC_SB_LINES,$(if $($(name)),-D$(name)=$($(name))))
export VERILOG_DEFINES ?= $(strip $(PLC_GEOMETRY))

# Front end
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Map each module on its own, because abc did not finish the flattened slice in 90 minutes
export SYNTH_HIERARCHICAL ?= 1

# Use the short area script, because the speed script did not finish the slice
export ABC_AREA ?= 1

# RAM macros
PLC_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
             fakeram7_64x256 fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(PLC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PLC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Adder mapping
export ADDER_MAP_FILE =

# Unit parameters
# Give a unit top the parameters of its instance in plc_slice.
export VERILOG_TOP_PARAMS = $(if $(filter plc_resp_sched,$(DESIGN_NAME)),FAIL_PORTS 3)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# Clock tree synthesis
# The stock repair after clock tree synthesis is skipped and run from syn/pnr_cts.tcl instead,
# once the port clock carries the insertion delay. Repairing against an ideal port clock put
# about 150 ps of hold on every input that reaches a register or macro directly.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(PLC_ROOT)/syn/pnr_cts.tcl

# Repair hold to 50 ps, because the routed parasitics took up to 21.4 ps from flop-to-port
# paths of the front end and the CSR that the global routing estimate had passed with 20 ps.
export HOLD_SLACK_MARGIN = 50

# Sign-off figures per corner, read by syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(PLC_ROOT)/syn/pnr_final.tcl
