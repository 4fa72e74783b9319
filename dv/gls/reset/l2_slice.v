// Slice netlist from X through reset with every port idle
`timescale 1ns / 1ps
module tb_reset_l2_slice;

  localparam RESET_CYCLES = 4;
  localparam RUN_CYCLES = 200;

  `include "reset_check.vh"
  `include "tile_ports.vh"

  task hold_idle;
    begin
    end
  endtask

  // Control: every valid and ready of the client, AXI, memory, host and APB ports, the
  // APB error and the interrupt. Data: payloads, IDs and responses.
  task check_control;
    begin
      `RESET_KNOWN(cp_req_ready, "cp_req_ready")
      `RESET_KNOWN(cp_rsp_valid, "cp_rsp_valid")
      `RESET_KNOWN(ce_awready, "ce_awready")
      `RESET_KNOWN(ce_wready, "ce_wready")
      `RESET_KNOWN(ce_bvalid, "ce_bvalid")
      `RESET_KNOWN(ce_arready, "ce_arready")
      `RESET_KNOWN(ce_rvalid, "ce_rvalid")
      `RESET_KNOWN(hio_awready, "hio_awready")
      `RESET_KNOWN(hio_wready, "hio_wready")
      `RESET_KNOWN(hio_bvalid, "hio_bvalid")
      `RESET_KNOWN(hio_arready, "hio_arready")
      `RESET_KNOWN(hio_rvalid, "hio_rvalid")
      `RESET_KNOWN(m_awvalid, "m_awvalid")
      `RESET_KNOWN(m_wvalid, "m_wvalid")
      `RESET_KNOWN(m_bready, "m_bready")
      `RESET_KNOWN(m_arvalid, "m_arvalid")
      `RESET_KNOWN(m_rready, "m_rready")
      `RESET_KNOWN(ho_req_ready, "ho_req_ready")
      `RESET_KNOWN(ho_wb_ready, "ho_wb_ready")
      `RESET_KNOWN(ho_rcl_valid, "ho_rcl_valid")
      `RESET_KNOWN(ho_gnt_valid, "ho_gnt_valid")
      `RESET_KNOWN(apb_pready, "apb_pready")
      `RESET_KNOWN(apb_pslverr, "apb_pslverr")
      `RESET_KNOWN(irq, "irq")
    end
  endtask

endmodule
