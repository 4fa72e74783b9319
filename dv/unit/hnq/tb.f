+incdir+${DSY_ROOT}/rtl/include
${DSY_ROOT}/rtl/common/dsy_fifo.v
${DSY_ROOT}/rtl/common/dsy_ram_1r1w.v
${DSY_ROOT}/rtl/front/dsy_wfq.v
${DSY_ROOT}/rtl/front/dsy_hnq_wake.v
${DSY_ROOT}/rtl/front/dsy_hnq_xt.v
${DSY_ROOT}/rtl/front/dsy_hnq_count.v
${DSY_ROOT}/rtl/front/dsy_hnq_issue.v
${DSY_ROOT}/rtl/front/dsy_hnq.v
${DSY_ROOT}/dv/sva/wfq_sva.sv
${DSY_ROOT}/dv/sva/hnq_sva.sv
${DSY_ROOT}/dv/sva/maint_hold_sva.sv
${DSY_ROOT}/dv/sva/alloc_hold_sva.sv
${DSY_ROOT}/dv/unit/hnq/tb_hnq.sv
