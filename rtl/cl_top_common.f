+incdir+rtl/common
rtl/pkg/cl_pkg.sv
rtl/pkg/cl_reg_pkg.sv
rtl/pkg/cl_ldpc_pkg.sv
rtl/pkg/cl_ram_tiling_pkg.sv
rtl/pkg/cl_job_pkg.sv
rtl/common/cl_arb_rr.sv
rtl/common/cl_fifo.sv
rtl/common/cl_popcount.sv
rtl/common/cl_ram_1p.sv
rtl/common/cl_ram_1r1w.sv
rtl/common/cl_secded_enc.sv
rtl/common/cl_secded_dec.sv
rtl/common/cl_secded_word.sv
rtl/common/cl_ram_ecc_group.sv
rtl/common/cl_ram_ecc_1p.sv
rtl/common/cl_ram_ecc_1r1w.sv
rtl/common/cl_ecc_seen.sv
rtl/common/cl_rst_sync.sv
rtl/regs/cl_regs.sv
rtl/regs/cl_regs_axil.sv
rtl/regs/cl_regs_counters.sv
rtl/regs/cl_regs_log.sv
rtl/regs/cl_regs_local.sv
rtl/regs/cl_regs_rings.sv
rtl/regs/cl_regs_tables.sv
rtl/axi/cl_axi.sv
rtl/axi/cl_axi_addr.sv
rtl/axi/cl_axi_credit.sv
rtl/axi/cl_axi_front.sv
rtl/axi/cl_axi_request.sv
rtl/axi/cl_axi_rd.sv
rtl/axi/cl_axi_rd_buffer.sv
rtl/axi/cl_axi_split.sv
rtl/axi/cl_axi_wr.sv
rtl/axi/cl_axi_wr_buffer.sv
rtl/sched/cl_sched.sv
rtl/sched/cl_sched_abort.sv
rtl/sched/cl_sched_cmd.sv
rtl/sched/cl_sched_core.sv
rtl/sched/cl_sched_cpl.sv
rtl/sched/cl_sched_ctx.sv
rtl/sched/cl_sched_desc.sv
rtl/sched/cl_sched_freelist.sv
rtl/sched/cl_sched_gen.sv
rtl/sched/cl_sched_in.sv
rtl/sched/cl_sched_out.sv
rtl/sched/cl_sched_queues.sv
rtl/sched/cl_sched_result.sv
rtl/sched/cl_sched_rules.sv
rtl/sched/cl_sched_sense_done.sv
rtl/sched/cl_sched_soft.sv
rtl/sched/cl_sched_step.sv
rtl/sched/cl_sched_xor.sv
rtl/sched/cl_sched_xor_cmd.sv
rtl/sched/cl_sched_xor_view.sv
rtl/sense/cl_sense.sv
rtl/sense/cl_sense_hist.sv
rtl/sense/cl_sense_ingest.sv
rtl/sense/cl_sense_jobs.sv
rtl/sense/cl_sense_plan.sv
rtl/vref/cl_valley_pkg.sv
rtl/vref/cl_vref.sv
rtl/vref/cl_vref_count.sv
rtl/vref/cl_vref_search.sv
rtl/vref/cl_vref_table.sv
rtl/descr/cl_descr.sv
rtl/soft/cl_soft_slots.sv
rtl/soft/cl_soft_load.sv
rtl/soft/cl_soft_map.sv
rtl/soft/cl_soft.sv
rtl/dmem/cl_dmem.sv
rtl/dmem/cl_dmem_bank.sv
rtl/dmem/cl_dmem_dispatch.sv
rtl/dmem/cl_dmem_emem.sv
rtl/dmem/cl_dmem_queue.sv
rtl/ldpc/cl_ldpc.sv
rtl/ldpc/cl_ldpc_ctrl.sv
rtl/ldpc/cl_ldpc_issue.sv
rtl/ldpc/cl_ldpc_rows.sv
rtl/ldpc/cl_ldpc_engine.sv
rtl/ldpc/cl_ldpc_lanes.sv
rtl/ldpc/cl_ldpc_out.sv
rtl/ldpc/cl_ldpc_shifter.sv
rtl/post/cl_post.sv
rtl/post/cl_post_count.sv
rtl/post/cl_post_crc.sv
rtl/post/cl_post_buffer.sv
rtl/post/cl_post_out.sv
rtl/post/cl_post_syndrome.sv
rtl/xor/cl_xor_list.sv
rtl/xor/cl_xor_acc.sv
rtl/xor/cl_xor.sv
rtl/top/cl_top.sv
