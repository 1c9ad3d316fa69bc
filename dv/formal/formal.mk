# Proofs of the FIFO, round-robin arbiter and burst credit properties, and the
# same properties as concurrent assertions under random stimulus in Verilator
FORMAL_OUT := $(BUILD)/formal
FORMAL_PROOFS := fv_fifo fv_arb_rr fv_axi_credit
FORMAL_SIM_SRCS := rtl/pkg/cl_code_pkg_z256.sv rtl/pkg/cl_pkg.sv rtl/common/cl_fifo.sv \
  rtl/common/cl_arb_rr.sv rtl/axi/cl_axi_credit.sv \
  $(addprefix dv/formal/,$(addsuffix .sv,$(FORMAL_PROOFS))) dv/formal/fv_sim.sv

.PHONY: formal formal-sim $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS)) formal-sim

# sby prints PASS only for a finished proof; UNKNOWN, FAIL and ERROR fail here
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	mkdir -p $(FORMAL_OUT)
	rm -rf $(FORMAL_OUT)/$*
	cd dv/formal && TMPDIR=/tmp sby -f -d $(abspath $(FORMAL_OUT))/$* $*.sby > $(abspath $(FORMAL_OUT))/$*.log 2>&1 || true
	@grep -q "DONE (PASS" $(FORMAL_OUT)/$*.log || { tail -20 $(FORMAL_OUT)/$*.log; echo "formal $*: not proven"; exit 1; }
	@echo "formal $*: proven"

formal-sim:
	mkdir -p $(FORMAL_OUT)/sim
	verilator --binary --assert --timing -Wno-fatal -Irtl/common $(FORMAL_SIM_SRCS) \
	  --top-module fv_sim -Mdir $(FORMAL_OUT)/sim -j 2 > $(FORMAL_OUT)/sim.build.log 2>&1
	$(FORMAL_OUT)/sim/Vfv_sim +seed=1 | tee $(FORMAL_OUT)/sim.log
	@grep -q "^fv_sim: .* 0 assertion failures" $(FORMAL_OUT)/sim.log
