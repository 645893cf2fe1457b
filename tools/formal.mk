# Formal proof commands. The Makefile uses only the variables below.

# one proof run: shell variables sby (proof file), task (empty for none)
# and dir (work folder, absolute) set by the caller. The run starts in the
# proof file's folder, which its file list is relative to.
SBY ?= sby
FORMAL_TIMEOUT ?= 420
FORMAL_RUN = cd $$(dirname $$sby) && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$dir $$(basename $$sby) $$task
