# DESIGN READ CHECK
# Every shipped build is read, because some reads of a table can pass its
# end only where a channel has one die. ELAB_BLACKBOX names wrapper modules
# that are cells in the layout build, such as the clock gate, and are read
# as black boxes.
ELAB_TOP      ?= sm_top
ELAB_BUILDS   ?= $(BUILDS)
ELAB_BLACKBOX ?=

.PHONY: elab
elab: $(addprefix elab-,$(ELAB_BUILDS))

.PHONY: $(addprefix elab-,$(ELAB_BUILDS))
$(addprefix elab-,$(ELAB_BUILDS)): elab-%:
	$(TIMED) $(BUILD)/elab/$*/elab.time tools/elab.sh $(BUILD)/elab/$* $(ELAB_TOP) $(RTL_DIR)/build_$*.f $(ELAB_BLACKBOX)
