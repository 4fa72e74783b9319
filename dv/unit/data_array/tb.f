+incdir+${DSY_ROOT}/rtl/include
${DSY_ROOT}/rtl/common/dsy_fifo.v
${DSY_ROOT}/rtl/common/dsy_ram_1p.v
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
${DSY_ROOT}/dv/sva/data_array_sva.sv
${DSY_ROOT}/dv/sva/atomic_alu_sva.sv
${DSY_ROOT}/dv/unit/data_array/tb_data_array.sv
