# SYNTHESIS
# SYNTH_BUILD names the file list (min, default or max). BUILD=min and the
# like are taken as SYNTH_BUILD too, and the output then goes to build/.
SYNTH_UNITS   := sm_regs sm_queue sm_admin sm_admin_log sm_dma sm_vector sm_chunk sm_wbuf \
                 sm_sched sm_media_route sm_chan sm_bch sm_enc_source sm_recover
SYNTH_SDC     ?= syn/sm_top.sdc
SYNTH_THREADS ?= 2
SYNTH_OPTIONS ?=
SYNTH_BUILD   ?= $(if $(filter min default max,$(BUILD)),$(BUILD),default)
SYNTH_LIST     = $(SYNTH_BUILD)
SYNTH_DIR      = $(if $(filter min default max,$(BUILD)),build,$(BUILD))/synth

# The top-level run also reports the worst paths into each unit.
SYNTH_TOP_GROUPS := u_regs u_queue u_admin u_admin_log u_dma u_vector u_chunk u_wbuf u_sched \
                    u_media_route g_chan[0].u_chan u_bch g_enc_source[0].u_enc_source u_recover

SYNTH_ENV = SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_OPTIONS='$(SYNTH_OPTIONS)'

.PHONY: synth synth-unit synth-units

synth-unit:
	@test -n "$(filter $(UNIT),$(SYNTH_UNITS))" || \
	  { echo "synth-unit: UNIT must be one of $(SYNTH_UNITS)"; exit 1; }
	$(SYNTH_ENV) tools/synth.sh $(SYNTH_DIR)/$(UNIT)_$(SYNTH_LIST) $(UNIT) \
	  $(RTL_DIR)/build_$(SYNTH_LIST).f $(SYNTH_SDC)

# Every unit runs, and the slack of each is listed at the end. A unit that
# did not run leaves no summary and is listed as missing.
synth-units:
	@status=0; for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit SYNTH_BUILD=$(SYNTH_LIST) || status=1; \
	done; \
	for unit in $(SYNTH_UNITS); do \
	  summary=$(SYNTH_DIR)/$${unit}_$(SYNTH_LIST)/summary.txt; \
	  if [ -f $$summary ]; then \
	    printf '%-16s %s\n' $$unit "$$(grep -o 'the clock of .*' $$summary | head -n 1)"; \
	  else \
	    printf '%-16s %s\n' $$unit 'missing'; status=1; \
	  fi; \
	done; exit $$status

synth:
	$(SYNTH_ENV) SYNTH_PATH_GROUPS='$(SYNTH_TOP_GROUPS)' \
	  tools/synth.sh $(SYNTH_DIR)/sm_top_$(SYNTH_LIST) sm_top \
	  $(RTL_DIR)/build_$(SYNTH_LIST).f $(SYNTH_SDC)
