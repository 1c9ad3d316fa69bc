# Proofs of the block's own properties, and the same properties as concurrent
# assertions under random stimulus in Verilator
FORMAL_OUT := $(BUILD)/formal
FORMAL_PROOFS := fv_fifo fv_arb_rr fv_axi_credit fv_soft_slots fv_dmem_queue fv_dmem_queue_hard \
  fv_dmem_dispatch fv_sched_abort fv_sched_age fv_ldpc_ctrl fv_axi_rd_buffer fv_axi_wr_buffer fv_axi_wr \
  fv_vref_search fv_vref_search_behind fv_regs_log fv_xor_list
FORMAL_SIM_SRCS := rtl/pkg/cl_code_pkg_z256.sv rtl/pkg/cl_pkg.sv rtl/common/cl_fifo.sv \
  rtl/common/cl_arb_rr.sv rtl/axi/cl_axi_credit.sv \
  dv/formal/fv_reset.sv dv/formal/fv_fifo.sv dv/formal/fv_arb_rr.sv dv/formal/fv_axi_credit.sv \
  dv/formal/fv_sim.sv

# The block harnesses run with the RTL's own assertions compiled out,
# because the random drivers keep only to what the harnesses require
FORMAL_BLOCK_SRCS := rtl/pkg/cl_code_pkg_z256.sv rtl/pkg/cl_pkg.sv rtl/pkg/cl_reg_pkg.sv \
  rtl/pkg/cl_ldpc_pkg.sv rtl/pkg/cl_job_pkg.sv \
  rtl/vref/cl_valley_pkg.sv rtl/common/cl_fifo.sv rtl/common/cl_ram_1r1w.sv \
  rtl/common/cl_secded_enc.sv rtl/common/cl_secded_dec.sv rtl/common/cl_ram_ecc_1r1w.sv \
  rtl/soft/cl_soft_slots.sv rtl/dmem/cl_dmem_queue.sv rtl/dmem/cl_dmem_dispatch.sv \
  rtl/sched/cl_sched_abort.sv rtl/ldpc/cl_ldpc_issue.sv rtl/ldpc/cl_ldpc_rows.sv \
  rtl/ldpc/cl_ldpc_ctrl.sv rtl/axi/cl_axi_rd_buffer.sv rtl/axi/cl_axi_wr_buffer.sv \
  rtl/common/cl_arb_rr.sv rtl/axi/cl_axi_split.sv rtl/axi/cl_axi_front.sv rtl/axi/cl_axi_addr.sv \
  rtl/axi/cl_axi_request.sv rtl/axi/cl_axi_wr.sv rtl/vref/cl_vref_search.sv rtl/regs/cl_regs_log.sv \
  rtl/xor/cl_xor_list.sv \
  dv/formal/fv_reset.sv dv/formal/fv_soft_slots.sv dv/formal/fv_dmem_queue.sv \
  dv/formal/fv_dmem_dispatch.sv dv/formal/fv_sched_abort.sv dv/formal/fv_ldpc_ctrl.sv \
  dv/formal/fv_axi_rd_buffer.sv dv/formal/fv_axi_wr_buffer.sv dv/formal/fv_axi_wr.sv \
  dv/formal/fv_vref_search.sv dv/formal/fv_regs_log.sv dv/formal/fv_xor_list.sv \
  dv/formal/fv_sim_block.sv

.PHONY: formal formal-sim formal-sim-block fv-vref $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS)) formal-sim formal-sim-block

fv-vref: formal-fv_vref_search formal-fv_vref_search_behind

# sby prints PASS only for a finished proof; UNKNOWN, FAIL, ERROR and
# TIMEOUT fail here
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	mkdir -p $(FORMAL_OUT)
	rm -rf $(FORMAL_OUT)/$*
	cd dv/formal && TMPDIR=/tmp sby -f -d $(abspath $(FORMAL_OUT))/$* $*.sby > $(abspath $(FORMAL_OUT))/$*.log 2>&1 || true
	@grep -q "DONE (PASS" $(FORMAL_OUT)/$*.log || { tail -20 $(FORMAL_OUT)/$*.log; echo "formal $*: not proven"; exit 1; }
	@echo "formal $*: proven, $$(sed -n 's/.*Elapsed process time.*(\([0-9]*\))$$/\1/p' $(FORMAL_OUT)/$*.log) s of process time"

formal-sim:
	mkdir -p $(FORMAL_OUT)/sim
	verilator --binary --assert --timing -Wno-fatal -Irtl/common $(FORMAL_SIM_SRCS) \
	  --top-module fv_sim -Mdir $(FORMAL_OUT)/sim -j 2 > $(FORMAL_OUT)/sim.build.log 2>&1
	$(FORMAL_OUT)/sim/Vfv_sim +seed=1 | tee $(FORMAL_OUT)/sim.log
	@grep -q "^fv_sim: .* 0 assertion failures" $(FORMAL_OUT)/sim.log

formal-sim-block:
	mkdir -p $(FORMAL_OUT)/sim_block
	verilator --binary --assert --timing -Wno-fatal -Irtl/common -Idv/formal +define+CL_NO_ASSERT \
	  $(FORMAL_BLOCK_SRCS) --top-module fv_sim_block -Mdir $(FORMAL_OUT)/sim_block -j 2 \
	  > $(FORMAL_OUT)/sim_block.build.log 2>&1 || { tail -30 $(FORMAL_OUT)/sim_block.build.log; exit 1; }
	$(FORMAL_OUT)/sim_block/Vfv_sim_block +seed=1 | tee $(FORMAL_OUT)/sim_block.log
	@grep -q "^fv_sim_block: .* 0 assertion failures" $(FORMAL_OUT)/sim_block.log
