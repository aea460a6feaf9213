# Layout settings of every unit on ASAP7. The TF_* variables come from the
# pnr targets of the Makefile and the unit's row of syn/pnr/units.tsv.
include $(TF_ROOT)/syn/config.mk

export SYNTH_CANONICALIZE_TCL = $(TF_ROOT)/syn/pnr/cut.tcl
export TF_CUT

# At 40 % utilization and a density of 0.60 the first detailed route of the
# MAP unit left 14,623 violations, nearly all pin access on M1 and M2, so the
# cells are spread further. A unit with thousands of ports at its cuts gets a
# die side in its row instead (for example 190um), from the room of its pins,
# and so does a RAM wrapper, whose macros are up to 42 um tall.
ifneq ($(filter %um,$(TF_UTILIZATION)),)
TF_SIDE := $(TF_UTILIZATION:%um=%)
export DIE_AREA = 0 0 $(TF_SIDE) $(TF_SIDE)
export CORE_AREA = 2 2 $(shell echo $$(( $(TF_SIDE) - 2 ))) $(shell echo $$(( $(TF_SIDE) - 2 )))
else
export CORE_UTILIZATION = $(TF_UTILIZATION)
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.50
export TNS_END_PERCENT = 100

# Hold is repaired on the parasitics of placement and global routing, and the
# detailed routes of a macro pin fed straight from a port (20 ps minimum
# input delay against a hold time of about 50 ps) added a few picoseconds,
# so the repair aims 10 ps above zero. At 20 ps the repair of a small RAM
# wrapper stopped near +11 ps at the flow's buffer limit (RSZ-0060).
export HOLD_SLACK_MARGIN = 10
export PRE_CTS_TCL = $(TF_ROOT)/syn/pnr/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(TF_ROOT)/syn/pnr/hold_buffers.tcl

# Units with wide buses at a cut have thousands of ports, so pins also go on
# M6 and M7.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
