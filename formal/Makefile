# ============================================================================
# Makefile : SymbiYosys proofs of capture, scheduler, store and supervisor
# ============================================================================

BUILD   ?= $(CURDIR)/../build/formal
SBY     ?= sby
TIMEOUT ?= 600

PROOFS = capture_prove capture_cover sched_prove sched_cover
STORE_PROOFS  = store_zero_sum store_whole store_offset_sum store_gain_sum store_freeze store_update store_cover
STORE_TIMEOUT ?= 900
PROOFS += $(STORE_PROOFS)
PROOFS += supervisor_prove supervisor_cover

# abc stalls when TMPDIR is a long path, so its scratch files go to /tmp
export TMPDIR := /tmp

.PHONY: all $(PROOFS)

all: $(PROOFS)

capture_prove capture_cover: capture_%: capture.sby skw_capture_formal.sv
	timeout $(TIMEOUT) $(SBY) -f -d $(BUILD)/$@ capture.sby $*

sched_prove sched_cover: sched_%: sched.sby skw_sched_formal.sv
	timeout $(TIMEOUT) $(SBY) -f -d $(BUILD)/$@ sched.sby $*

# the two sum inductions take the longest, a few minutes each
$(STORE_PROOFS): store_%: store.sby skw_store_formal.sv
	timeout $(STORE_TIMEOUT) $(SBY) -f -d $(BUILD)/$@ store.sby $*

supervisor_prove supervisor_cover: supervisor_%: supervisor.sby skw_supervisor_formal.sv
	timeout $(TIMEOUT) $(SBY) -f -d $(BUILD)/$@ supervisor.sby $*
