+incdir+${DSY_ROOT}/rtl/include
${DSY_ROOT}/rtl/front/dsy_wfq.v
${DSY_ROOT}/dv/sva/wfq_sva.sv
${DSY_ROOT}/dv/unit/wfq/tb_wfq.sv
