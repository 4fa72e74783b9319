+incdir+${DSY_ROOT}/rtl/include
${DSY_ROOT}/rtl/data/dsy_atomic_unpack.v
${DSY_ROOT}/rtl/data/dsy_atomic_alu.v
${DSY_ROOT}/dv/sva/atomic_alu_sva.sv
${DSY_ROOT}/dv/unit/atomic_alu/tb_atomic_alu.sv
