+incdir+${DSY_ROOT}/rtl/include
${DSY_ROOT}/rtl/common/dsy_fifo.v
${DSY_ROOT}/rtl/common/dsy_ram_1r1w.v
${DSY_ROOT}/rtl/miss/dsy_mshr_rr.v
${DSY_ROOT}/rtl/miss/dsy_mshr_fetch.v
${DSY_ROOT}/rtl/miss/dsy_mshr_fill.v
${DSY_ROOT}/rtl/miss/dsy_mshr_answer.v
${DSY_ROOT}/rtl/miss/dsy_mshr.v
${DSY_ROOT}/dv/sva/mshr_sva.sv
${DSY_ROOT}/dv/unit/mshr/tb_mshr.sv
