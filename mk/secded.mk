# SEC-DED CODEC PROOF
# The codec is combinational, so one step covers every data word and every
# flip position. Each width is proven by BDDs in ABC: the model is collapsed,
# and it passes only when every assertion output is the constant 0 and the
# number of outputs is that of the harness. SymbiYosys with smtbmc does not
# finish at the full width (the check bits are parities over half the word),
# so it runs at the small widths only, as a second engine.
SECDED_YOSYS ?= $(or $(YOSYS),yosys)
SECDED_ABC ?= yosys-abc
SECDED_SBY ?= $(or $(SBY),sby)
SECDED_TIMEOUT ?= 900
SECDED_SOURCES := rtl/smp_secded_enc.v rtl/smp_secded_dec.v formal/secded/smp_secded_fv.sv
SECDED_BDD := w247 w11 w8
SECDED_SMT := w11 w8
SECDED_PARAMS_w247 :=
SECDED_PARAMS_w11 := -G DATA_W=11 -G CHECK_W=5
SECDED_PARAMS_w8 := -G DATA_W=8 -G CHECK_W=5
SECDED_ASSERTS_w247 := 8
SECDED_ASSERTS_w11 := 9
SECDED_ASSERTS_w8 := 9
SECDED_OUT := $(BUILD)/formal-secded

.PHONY: formal-secded

formal-secded:
	@rm -rf $(SECDED_OUT)
	@mkdir -p $(SECDED_OUT)
	@bdd() { \
	  d=$(SECDED_OUT)/$$1; shift; mkdir -p $$d; start=$$(date +%s); \
	  $(SECDED_YOSYS) -q -l $$d/yosys.log -p "read_slang -I rtl/include $$* $(SECDED_SOURCES) --top smp_secded_fv; \
	    script formal/secded/smp_secded.ys; write_aiger -I -B -zinit -no-startoffset $$d/smp_secded.aig" \
	    > /dev/null 2>&1 && \
	  timeout $(SECDED_TIMEOUT) $(SECDED_ABC) -c "read_aiger $$d/smp_secded.aig; fold; strash; print_stats; \
	    collapse; muxes; strash; print_stats; iprove" > $$d/abc.log 2>&1; \
	  echo $$(( $$(date +%s) - start )) > $$d/secs; }; \
	smt() { \
	  timeout $(SECDED_TIMEOUT) $(SECDED_SBY) -f -d $(SECDED_OUT)/smt_$$1 formal/secded/smp_secded.sby $$1 \
	    > $(SECDED_OUT)/smt_$$1.log 2>&1; }; \
	$(foreach t,$(SECDED_BDD),bdd $(t) $(SECDED_PARAMS_$(t)) & ) \
	$(foreach t,$(SECDED_SMT),smt $(t) & ) \
	wait
	@status=0; $(foreach t,$(SECDED_BDD),want_$(t)=$(SECDED_ASSERTS_$(t));) \
	for t in $(SECDED_BDD); do \
	  d=$(SECDED_OUT)/$$t; eval want=\$$want_$$t; \
	  outs=$$(grep -m1 -o 'i/o = *[0-9]*/ *[0-9]*' $$d/abc.log 2>/dev/null | sed 's/.*\/ *//'); \
	  if grep -q '^UNSATISFIABLE' $$d/abc.log 2>/dev/null && [ "$$outs" = "$$want" ]; then \
	    echo "formal-secded $$t: proven by BDDs, combinational at depth 1, $$outs assertions ($$(cat $$d/secs) s)"; \
	  else \
	    tail -n 20 $$d/abc.log 2>/dev/null || tail -n 20 $$d/yosys.log 2>/dev/null; \
	    echo "formal-secded $$t: not proven ($${outs:-no} of $$want assertions read), see $$d"; \
	    status=1; \
	  fi; \
	done; \
	for t in $(SECDED_SMT); do \
	  log=$(SECDED_OUT)/smt_$$t.log; \
	  secs=$$(sed -n 's/.*summary: Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$log 2>/dev/null); \
	  if grep -q "DONE (PASS" $$log 2>/dev/null; then \
	    echo "formal-secded $$t-smt: proven by smtbmc bitwuzla, combinational at depth 1 ($$secs s)"; \
	  else \
	    tail -n 20 $$log 2>/dev/null; \
	    echo "formal-secded $$t-smt: not proven, see $$log"; \
	    status=1; \
	  fi; \
	done; \
	if [ $$status -eq 0 ]; then echo "PASS: formal-secded"; \
	else echo "FAIL: formal-secded a task did not pass"; exit 1; fi

FORMAL_TARGETS += formal-secded
