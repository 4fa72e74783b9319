+incdir+${DSY_ROOT}/rtl/include
+incdir+${DSY_ROOT}/dv/unit/tag_pipe
${DSY_ROOT}/rtl/common/dsy_ram_1r1w.v
${DSY_ROOT}/rtl/pipe/dsy_tag_plru_touch.v
${DSY_ROOT}/rtl/pipe/dsy_tag_victim.v
${DSY_ROOT}/rtl/pipe/dsy_tag_mask_group.v
${DSY_ROOT}/rtl/pipe/dsy_tag_host.v
${DSY_ROOT}/rtl/pipe/dsy_tag_commit.v
${DSY_ROOT}/rtl/pipe/dsy_tag_pipe.v
${DSY_ROOT}/dv/sva/tag_host_sva.sv
${DSY_ROOT}/dv/sva/tag_pipe_sva.sv
${DSY_ROOT}/dv/unit/tag_pipe/tb_tag_pipe.sv
