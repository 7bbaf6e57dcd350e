# DESIGN READ CHECK
# ELAB_BLACKBOX names wrapper modules that are cells in the layout build,
# such as the clock gate, and are read as black boxes.
ELAB_TOP      ?= sm_top
ELAB_LIST     ?= $(RTL_DIR)/build_default.f
ELAB_BLACKBOX ?=

.PHONY: elab
elab:
	$(TIMED) $(BUILD)/elab/elab.time tools/elab.sh $(BUILD)/elab $(ELAB_TOP) $(ELAB_LIST) $(ELAB_BLACKBOX)
