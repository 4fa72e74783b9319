+incdir+${DSY_ROOT}/rtl/include
${DSY_ROOT}/rtl/common/dsy_reset_sync.v
${DSY_ROOT}/rtl/common/dsy_fifo.v
${DSY_ROOT}/rtl/common/dsy_ram_1p.v
${DSY_ROOT}/rtl/common/dsy_ram_1r1w.v
${DSY_ROOT}/rtl/front/dsy_wfq.v
${DSY_ROOT}/rtl/port/dsy_client_rid_alloc.v
${DSY_ROOT}/rtl/port/dsy_client_rsp_queue.v
${DSY_ROOT}/rtl/port/dsy_client_rsp.v
${DSY_ROOT}/rtl/port/dsy_client_port.v
${DSY_ROOT}/rtl/port/dsy_axi_burst_check.v
${DSY_ROOT}/rtl/port/dsy_axi_wr.v
${DSY_ROOT}/rtl/port/dsy_axi_rd.v
${DSY_ROOT}/rtl/port/dsy_axi_port.v
${DSY_ROOT}/rtl/front/dsy_ingress.v
${DSY_ROOT}/rtl/front/dsy_hnq_wake.v
${DSY_ROOT}/rtl/front/dsy_hnq_xt.v
${DSY_ROOT}/rtl/front/dsy_hnq_count.v
${DSY_ROOT}/rtl/front/dsy_hnq_issue.v
${DSY_ROOT}/rtl/front/dsy_hnq.v
${DSY_ROOT}/rtl/pipe/dsy_tag_plru_touch.v
${DSY_ROOT}/rtl/pipe/dsy_tag_victim.v
${DSY_ROOT}/rtl/pipe/dsy_tag_mask_group.v
${DSY_ROOT}/rtl/pipe/dsy_tag_host.v
${DSY_ROOT}/rtl/pipe/dsy_tag_commit.v
${DSY_ROOT}/rtl/pipe/dsy_tag_pipe.v
${DSY_ROOT}/rtl/data/dsy_secded_enc.v
${DSY_ROOT}/rtl/data/dsy_secded_dec.v
${DSY_ROOT}/rtl/data/dsy_atomic_unpack.v
${DSY_ROOT}/rtl/data/dsy_atomic_alu.v
${DSY_ROOT}/rtl/data/dsy_atomic_stage.v
${DSY_ROOT}/rtl/data/dsy_data_modify.v
${DSY_ROOT}/rtl/data/dsy_data_word.v
${DSY_ROOT}/rtl/data/dsy_data_bank_queue.v
${DSY_ROOT}/rtl/data/dsy_data_bank_issue.v
${DSY_ROOT}/rtl/data/dsy_data_bank_read.v
${DSY_ROOT}/rtl/data/dsy_data_bank_merge.v
${DSY_ROOT}/rtl/data/dsy_data_bank_scrub.v
${DSY_ROOT}/rtl/data/dsy_data_bank_event.v
${DSY_ROOT}/rtl/data/dsy_data_bank.v
${DSY_ROOT}/rtl/data/dsy_data_mop.v
${DSY_ROOT}/rtl/data/dsy_data_rsp_join.v
${DSY_ROOT}/rtl/data/dsy_data_array.v
${DSY_ROOT}/rtl/miss/dsy_mshr_rr.v
${DSY_ROOT}/rtl/miss/dsy_mshr_fetch.v
${DSY_ROOT}/rtl/miss/dsy_mshr_fill.v
${DSY_ROOT}/rtl/miss/dsy_mshr_answer.v
${DSY_ROOT}/rtl/miss/dsy_mshr.v
${DSY_ROOT}/rtl/miss/dsy_wbb.v
${DSY_ROOT}/rtl/miss/dsy_mem_sched.v
${DSY_ROOT}/rtl/maint/dsy_maint.v
${DSY_ROOT}/rtl/regs/dsy_regs.v
${DSY_ROOT}/rtl/host/dsy_hod_dir.v
${DSY_ROOT}/rtl/host/dsy_hod_req.v
${DSY_ROOT}/rtl/host/dsy_hod_gnt.v
${DSY_ROOT}/rtl/host/dsy_hod_wb.v
${DSY_ROOT}/rtl/host/dsy_hod_rcl.v
${DSY_ROOT}/rtl/host/dsy_hod.v
${DSY_ROOT}/rtl/top/dsy_l2_slice.v
