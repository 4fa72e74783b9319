+incdir+${DSY_ROOT}/rtl/include
${DSY_ROOT}/rtl/common/dsy_fifo.v
${DSY_ROOT}/rtl/common/dsy_ram_1r1w.v
${DSY_ROOT}/rtl/front/dsy_wfq.v
${DSY_ROOT}/rtl/miss/dsy_wbb.v
${DSY_ROOT}/rtl/miss/dsy_mem_sched.v
${DSY_ROOT}/dv/sva/wfq_sva.sv
${DSY_ROOT}/dv/sva/wbb_sva.sv
${DSY_ROOT}/dv/sva/mem_sched_sva.sv
${DSY_ROOT}/dv/unit/wbb/tb_wbb.sv
