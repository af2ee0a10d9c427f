# ============================================================================
# Makefile : SymbiYosys proofs of capture and scheduler
# ============================================================================

BUILD   ?= $(CURDIR)/../build/formal
SBY     ?= sby
TIMEOUT ?= 180

PROOFS = capture_prove capture_cover sched_prove sched_cover

# abc stalls when TMPDIR is a long path, so its scratch files go to /tmp
export TMPDIR := /tmp

.PHONY: all $(PROOFS)

all: $(PROOFS)

capture_prove capture_cover: capture_%: capture.sby skw_capture_formal.sv
	timeout $(TIMEOUT) $(SBY) -f -d $(BUILD)/$@ capture.sby $*

sched_prove sched_cover: sched_%: sched.sby skw_sched_formal.sv
	timeout $(TIMEOUT) $(SBY) -f -d $(BUILD)/$@ sched.sby $*
