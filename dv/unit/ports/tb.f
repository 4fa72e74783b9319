+incdir+${DSY_ROOT}/rtl/include
${DSY_ROOT}/rtl/common/dsy_fifo.v
${DSY_ROOT}/rtl/common/dsy_ram_1r1w.v
${DSY_ROOT}/rtl/port/dsy_client_rid_alloc.v
${DSY_ROOT}/rtl/port/dsy_client_rsp_queue.v
${DSY_ROOT}/rtl/port/dsy_client_rsp.v
${DSY_ROOT}/rtl/port/dsy_client_port.v
${DSY_ROOT}/rtl/port/dsy_axi_burst_check.v
${DSY_ROOT}/rtl/port/dsy_axi_wr.v
${DSY_ROOT}/rtl/port/dsy_axi_rd.v
${DSY_ROOT}/rtl/port/dsy_axi_port.v
${DSY_ROOT}/dv/sva/client_port_sva.sv
${DSY_ROOT}/dv/sva/axi_port_sva.sv
${DSY_ROOT}/dv/unit/ports/tb_ports.sv
