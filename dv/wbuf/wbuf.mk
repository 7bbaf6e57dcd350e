# Unit testbench of the write buffer, on the default build.
WBUF_RTL      := sm_wbuf_pkg.sv sm_wbuf_ref.sv sm_wbuf_win_seq.sv sm_wbuf_opslot.sv sm_wbuf_win.sv sm_wbuf_fill.sv sm_wbuf_wr.sv sm_wbuf_rd.sv sm_wbuf.sv
WBUF_CHECKERS := checkers/sm_wbuf_checker.sv

# Sources not yet in the shared file lists are added here, and dropped again
# once the lists carry them.
wbuf_missing = $(addprefix $(RTL_DIR)/,$(filter-out $(file <$(RTL_DIR)/$(2)),$(1)))
WBUF_EXTRA   = $(call wbuf_missing,$(WBUF_RTL),sm_rtl.f) $(call wbuf_missing,$(WBUF_CHECKERS),sm_checkers.f)

wbuf_TIMEOUT := 2400

$(eval $(call cocotb_suite,wbuf,$(RTL_DIR)/build_default.f,sm_wbuf,test_wbuf,dv/wbuf,,$(WBUF_EXTRA)))
