+incdir+${DSY_ROOT}/rtl/include
${DSY_ROOT}/rtl/regs/dsy_regs.v
${DSY_ROOT}/dv/sva/regs_sva.sv
${DSY_ROOT}/dv/unit/regs/tb_regs.sv
