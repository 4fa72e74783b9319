+incdir+${DSY_ROOT}/rtl/include
${DSY_ROOT}/rtl/common/dsy_reset_sync.v
${DSY_ROOT}/rtl/common/dsy_fifo.v
${DSY_ROOT}/rtl/common/dsy_ram_1p.v
${DSY_ROOT}/rtl/common/dsy_ram_1r1w.v
${DSY_ROOT}/rtl/front/dsy_wfq.v
${DSY_ROOT}/rtl/port/dsy_client_port.v
${DSY_ROOT}/rtl/port/dsy_axi_port.v
${DSY_ROOT}/rtl/front/dsy_ingress.v
${DSY_ROOT}/rtl/front/dsy_hnq.v
${DSY_ROOT}/rtl/pipe/dsy_tag_pipe.v
${DSY_ROOT}/rtl/data/dsy_data_array.v
${DSY_ROOT}/rtl/miss/dsy_mshr.v
${DSY_ROOT}/rtl/miss/dsy_wbb.v
${DSY_ROOT}/rtl/miss/dsy_mem_sched.v
${DSY_ROOT}/rtl/regs/dsy_regs.v
${DSY_ROOT}/rtl/top/dsy_l2_slice.v
