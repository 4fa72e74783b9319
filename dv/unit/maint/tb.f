+incdir+${DSY_ROOT}/rtl/include
${DSY_ROOT}/rtl/common/dsy_fifo.v
${DSY_ROOT}/rtl/maint/dsy_maint.v
${DSY_ROOT}/dv/sva/maint_sva.sv
${DSY_ROOT}/dv/unit/maint/tb_maint.sv
