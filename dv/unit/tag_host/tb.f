+incdir+${DSY_ROOT}/rtl/include
${DSY_ROOT}/rtl/pipe/dsy_tag_host.v
${DSY_ROOT}/dv/unit/tag_host/tb_tag_host.sv
