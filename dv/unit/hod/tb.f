+incdir+${DSY_ROOT}/rtl/include
${DSY_ROOT}/rtl/common/dsy_fifo.v
${DSY_ROOT}/rtl/common/dsy_ram_1r1w.v
${DSY_ROOT}/rtl/host/dsy_hod_dir.v
${DSY_ROOT}/rtl/host/dsy_hod_req.v
${DSY_ROOT}/rtl/host/dsy_hod_gnt.v
${DSY_ROOT}/rtl/host/dsy_hod_wb.v
${DSY_ROOT}/rtl/host/dsy_hod_rcl.v
${DSY_ROOT}/rtl/host/dsy_hod.v
${DSY_ROOT}/dv/sva/hod_sva.sv
${DSY_ROOT}/dv/unit/hod/tb_hod.sv
