-f ${DSY_ROOT}/rtl/dsy_l2_slice.f
+incdir+${DSY_ROOT}/dv/top
${DSY_ROOT}/dv/sva/atomic_alu_sva.sv
${DSY_ROOT}/dv/sva/axi_port_sva.sv
${DSY_ROOT}/dv/sva/client_port_sva.sv
${DSY_ROOT}/dv/sva/data_array_sva.sv
${DSY_ROOT}/dv/sva/hnq_sva.sv
${DSY_ROOT}/dv/sva/hod_sva.sv
${DSY_ROOT}/dv/sva/ingress_sva.sv
${DSY_ROOT}/dv/sva/maint_pipe_sva.sv
${DSY_ROOT}/dv/sva/maint_hold_sva.sv
${DSY_ROOT}/dv/sva/alloc_hold_sva.sv
${DSY_ROOT}/dv/sva/maint_sva.sv
${DSY_ROOT}/dv/sva/mem_sched_sva.sv
${DSY_ROOT}/dv/sva/mshr_sva.sv
${DSY_ROOT}/dv/sva/regs_sva.sv
${DSY_ROOT}/dv/sva/tag_host_sva.sv
${DSY_ROOT}/dv/sva/tag_pipe_sva.sv
${DSY_ROOT}/dv/sva/wbb_sva.sv
${DSY_ROOT}/dv/sva/wb_rsv_sva.sv
${DSY_ROOT}/dv/sva/mem_r_sva.sv
${DSY_ROOT}/dv/sva/wfq_sva.sv
${DSY_ROOT}/dv/sva/cover_sva.sv
${DSY_ROOT}/dv/top/dsy_tb_pkg.sv
${DSY_ROOT}/dv/top/dsy_cs_monitor.sv
${DSY_ROOT}/dv/top/dsy_miss_stats.sv
${DSY_ROOT}/dv/top/dsy_client_bfm.sv
${DSY_ROOT}/dv/top/dsy_axi_master.sv
${DSY_ROOT}/dv/top/dsy_mem_model.sv
${DSY_ROOT}/dv/top/dsy_host_agent.sv
${DSY_ROOT}/dv/top/dsy_fcov.sv
${DSY_ROOT}/dv/top/tb_top.sv
