// Functional coverage of the commit stream and the slice ports

package dsy_fcov_pkg;

  typedef struct {
    bit valid;
    bit [3:0] opc;
    bit [2:0] outcome;
    bit [3:0] src;
    bit [6:0] rid;
    bit [40:0] line;
    bit half;
    bit [63:0] mask;
    bit sb_valid;
    bit [3:0] reason;
    bit [3:0] aop;
    bit [2:0] atype;
  } rec_t;

  // Filled by the commit-stream sampler at the clock edge, drained at the falling edge
  rec_t cs_q[$];

  // Off with +fcov_off, to measure what sampling costs
  bit enabled = 1'b1;

  // Directory sets in which a test has flipped an entry bit. The first chunk or host
  // request of the set meets the bad entry, so its record counts as the parity state.
  bit dir_flipped_sets[int];

endpackage

module dsy_fcov_cs (
    input logic clk,
    input logic cs_valid,
    input logic [3:0] cs_opc,
    input logic [2:0] cs_outcome,
    input logic [3:0] cs_src,
    input logic [6:0] cs_rid,
    input logic [40:0] cs_line,
    input logic cs_half,
    input logic [63:0] cs_mask,
    input logic cs_sb_valid,
    input logic [3:0] cs_sb_reason,
    input logic [3:0] cs_aop,
    input logic [2:0] cs_atype
);
  always @(posedge clk)
    if (dsy_fcov_pkg::enabled && !dsy_tb_pkg::in_reset && (cs_valid || cs_sb_valid)) begin
      dsy_fcov_pkg::rec_t rec;
      rec.valid = cs_valid;
      rec.opc = cs_opc;
      rec.outcome = cs_outcome;
      rec.src = cs_src;
      rec.rid = cs_rid;
      rec.line = cs_line;
      rec.half = cs_half;
      rec.mask = cs_mask;
      rec.sb_valid = cs_sb_valid;
      rec.reason = cs_sb_reason;
      rec.aop = cs_aop;
      rec.atype = cs_atype;
      dsy_fcov_pkg::cs_q.push_back(rec);
    end
endmodule

module dsy_fcov (
    input logic clk,
    input logic rst_n,
    input logic [63:0] cp_req_valid,
    input logic [511:0] cp_req_ready,
    input logic [255:0] cp_req_opcode,
    input logic [63:0] cp_req_size,
    input logic [3071:0] cp_req_addr,
    input logic [63:0] cp_req_last,
    input logic [191:0] cp_req_part,
    input logic [63:0] cp_req_scope,
    input logic [255:0] cp_req_aop,
    input logic [191:0] cp_req_atype,
    input logic [63:0] cp_rsp_valid,
    input logic [63:0] cp_rsp_ready,
    input logic [127:0] cp_rsp_status,
    input logic [255:0] cp_rsp_opcode,
    input logic m_arvalid,
    input logic m_arready,
    input logic [7:0] m_arid,
    input logic [47:0] m_araddr,
    input logic m_rvalid,
    input logic m_rready,
    input logic [7:0] m_rid,
    input logic [1:0] m_rresp,
    input logic [7:0] m_ruser,
    input logic m_awvalid,
    input logic m_awready,
    input logic [47:0] m_awaddr,
    input logic [7:0] m_awlen,
    input logic m_wvalid,
    input logic m_wready,
    input logic [7:0] m_wuser,
    input logic [1:0] axi_rvalid,
    input logic [1:0] axi_rready,
    input logic [3:0] axi_rresp,
    input logic m_bvalid,
    input logic m_bready,
    input logic [1:0] m_bresp,
    input logic ho_wb_valid,
    input logic ho_wb_ready,
    input logic [2:0] ho_wb_op,
    input logic [47:0] ho_wb_addr,
    input logic ho_wb_last,
    input logic [7:0] ho_wb_poison,
    input logic ho_gnt_valid,
    input logic ho_gnt_ready,
    input logic [7:0] ho_gnt_poison,
    input logic ho_rcl_valid,
    input logic ho_rcl_ready,
    input logic ho_rcl_op,
    input logic [47:0] ho_rcl_addr,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [31:0] apb_prdata,
    input logic apb_pready,
    input logic apb_pslverr
);
  import dsy_fcov_pkg::*;

  // Operation classes
  localparam int OpRd32 = 0;
  localparam int OpRd64 = 1;
  localparam int OpWrFull = 2;
  localparam int OpWrPartial = 3;
  localparam int OpAtomic = 4;
  localparam int OpCeRd = 5;
  localparam int OpCeWr = 6;
  localparam int OpHioRd = 7;
  localparam int OpHioWr = 8;
  localparam int OpHostRs = 9;
  localparam int OpHostRu = 10;
  localparam int OpWbData = 11;
  localparam int OpWbCtl = 12;
  localparam int OpMaint = 13;
  localparam int OpRepair = 14;

  // Results of one record
  localparam int ResHit = 0;
  localparam int ResMiss = 1;
  localparam int ResMerge = 2;
  localparam int ResFillWait = 3;
  localparam int ResPartial = 4;
  localparam int ResSentBack = 5;
  localparam int ResError = 6;

  // Directory state of a line as the host channels show it
  localparam int DirInvalid = 0;
  localparam int DirShared = 1;
  localparam int DirExclusive = 2;
  localparam int DirGrantPending = 3;
  localparam int DirRecall = 4;
  localparam int DirParity = 5;

  // Line state met by a maintenance step
  localparam int LineDirty = 0;
  localparam int LineClean = 1;
  localparam int LineHeld = 2;
  localparam int LineInFlight = 3;

  // Error paths seen at the ports
  localparam int PathReadPoison = 0;
  localparam int PathReadErr = 1;
  localparam int PathAtomicPoison = 2;
  localparam int PathAtomicErr = 3;
  localparam int PathCeReadSlverr = 4;
  localparam int PathWritebackPoison = 5;
  localparam int PathMemRead = 6;
  localparam int PathMemWrite = 7;
  localparam int PathFillPoison = 8;
  localparam int PathGrantPoison = 9;
  localparam int PathHostWbPoison = 10;
  localparam int PathHioReadSlverr = 11;

  // Commit stream codes
  localparam bit [3:0] OpcRead = 4'd0;
  localparam bit [3:0] OpcWrite = 4'd1;
  localparam bit [3:0] OpcAtomic = 4'd2;
  localparam bit [3:0] OpcHostRs = 4'd3;
  localparam bit [3:0] OpcHostRu = 4'd4;
  localparam bit [3:0] OpcCompl = 4'd5;
  localparam bit [3:0] OpcMaint = 4'd6;
  localparam bit [2:0] OutHit = 3'd0;
  localparam bit [2:0] OutMiss = 3'd1;
  localparam bit [2:0] OutError = 3'd4;
  localparam bit [3:0] ReasonMshr = 4'd1;
  localparam bit [3:0] ReasonRecall = 4'd2;
  localparam bit [3:0] ReasonWay = 4'd7;

  // Register offsets
  localparam bit [11:0] RegErrInfo = 12'h048;
  localparam bit [11:0] RegMntCmd = 12'h060;

  // Covergroups

  // Each operation class is crossed only with the results that the specification
  // allows it (interface specification, Commit stream and Memory read errors)
  covergroup cg_operation with function sample (int op, int result);
    cp_read: coverpoint op iff (op == OpRd32 || op == OpRd64 || op == OpCeRd || op == OpHioRd) {
      bins read_32 = {OpRd32};
      bins read_64 = {OpRd64};
      bins ce_read = {OpCeRd};
      bins hio_read = {OpHioRd};
    }
    // Only an atomic commits as ERROR, so a failed fetch shows as ERR at the read's port
    cp_read_result: coverpoint result iff (op == OpRd32 || op == OpRd64 || op == OpCeRd || op == OpHioRd) {
      bins hit = {ResHit};
      bins miss = {ResMiss};
      bins merge = {ResMerge};
      bins fill_in_flight = {ResFillWait};
      bins partial = {ResPartial};
      bins sent_back = {ResSentBack};
    }
    x_read_result: cross cp_read, cp_read_result;

    // Writes never fetch and commit as WRITE, so never as MISS
    cp_write: coverpoint op iff (op == OpWrFull || op == OpWrPartial || op == OpCeWr || op == OpHioWr) {
      bins write_full = {OpWrFull};
      bins write_partial = {OpWrPartial};
      bins ce_write = {OpCeWr};
      bins hio_write = {OpHioWr};
    }
    cp_write_result: coverpoint result iff (op == OpWrFull || op == OpWrPartial || op == OpCeWr || op == OpHioWr) {
      bins hit = {ResHit};
      bins fill_in_flight = {ResFillWait};
      bins partial = {ResPartial};
      bins sent_back = {ResSentBack};
    }
    x_write_result: cross cp_write, cp_write_result;

    // An atomic that fetches is a send-back, and ERROR when its own fetch failed
    cp_atomic_result: coverpoint result iff (op == OpAtomic) {
      bins hit = {ResHit};
      bins fill_in_flight = {ResFillWait};
      bins partial = {ResPartial};
      bins sent_back = {ResSentBack};
      bins error = {ResError};
    }

    cp_host_req: coverpoint op iff (op == OpHostRs || op == OpHostRu) {
      bins host_rs = {OpHostRs};
      bins host_ru = {OpHostRu};
    }
    cp_host_req_result: coverpoint result iff (op == OpHostRs || op == OpHostRu) {
      bins hit = {ResHit};
      bins fill_in_flight = {ResFillWait};
      bins partial = {ResPartial};
      bins sent_back = {ResSentBack};
    }
    x_host_req_result: cross cp_host_req, cp_host_req_result;

    // A data half waits only for a fill of its own cached half or for room to write
    // to memory, and a control message carries no data
    cp_wb_data_result: coverpoint result iff (op == OpWbData) {
      bins hit = {ResHit};
      bins fill_in_flight = {ResFillWait};
      bins sent_back = {ResSentBack};
    }
    cp_wb_ctl_result: coverpoint result iff (op == OpWbCtl) {
      bins hit = {ResHit};
      bins sent_back = {ResSentBack};
    }

    cp_maint_result: coverpoint result iff (op == OpMaint) {
      bins hit = {ResHit};
      bins fill_in_flight = {ResFillWait};
      bins sent_back = {ResSentBack};
    }
  endgroup

  // Wait reasons by operation class. HSEQ belongs to host I/O writes only, write-back
  // channel halves wait only for a fill, a write-back entry or a host slot, and a
  // maintenance step neither looks at the directory nor fetches nor takes an MSHR.
  covergroup cg_sendback with function sample (int op, int reason);
    cp_chunk: coverpoint op iff (op <= OpHioRd) {
      bins read_32 = {OpRd32};
      bins read_64 = {OpRd64};
      bins write_full = {OpWrFull};
      bins write_partial = {OpWrPartial};
      bins atomic = {OpAtomic};
      bins ce_read = {OpCeRd};
      bins ce_write = {OpCeWr};
      bins hio_read = {OpHioRd};
    }
    cp_chunk_reason: coverpoint reason iff (op <= OpHioRd) {
      bins none = {0};
      bins mshr = {1};
      bins recall = {2};
      bins wb = {3};
      bins mshr_res = {5};
      bins wbb_res = {6};
      bins way = {7};
      bins rcl_full = {8};
    }
    x_chunk_reason: cross cp_chunk, cp_chunk_reason;

    cp_hio_write_reason: coverpoint reason iff (op == OpHioWr) {
      bins none = {0};
      bins mshr = {1};
      bins recall = {2};
      bins wb = {3};
      bins hseq = {4};
      bins mshr_res = {5};
      bins wbb_res = {6};
      bins way = {7};
      bins rcl_full = {8};
    }

    cp_host_req: coverpoint op iff (op == OpHostRs || op == OpHostRu) {
      bins host_rs = {OpHostRs};
      bins host_ru = {OpHostRu};
    }
    cp_host_req_reason: coverpoint reason iff (op == OpHostRs || op == OpHostRu) {
      bins none = {0};
      bins mshr = {1};
      bins recall = {2};
      bins wb = {3};
      bins mshr_res = {5};
      bins wbb_res = {6};
      bins way = {7};
      bins rcl_full = {8};
    }
    x_host_req_reason: cross cp_host_req, cp_host_req_reason;

    cp_wb_data_reason: coverpoint reason iff (op == OpWbData) {
      bins none = {0};
      bins mshr = {1};
      bins wbb_res = {6};
    }
    cp_wb_ctl_reason: coverpoint reason iff (op == OpWbCtl) {
      bins none = {0};
    }

    cp_maint_reason: coverpoint reason iff (op == OpMaint) {
      bins none = {0};
      bins mshr = {1};
      bins wbb_res = {6};
      bins way = {7};
    }
  endgroup

  covergroup cg_wait with function sample (int reason, bit woken, int parts);
    cp_reached: coverpoint reason iff (!woken) {
      bins none = {0};
      bins mshr = {1};
      bins recall = {2};
      bins wb = {3};
      bins hseq = {4};
      bins mshr_res = {5};
      bins wbb_res = {6};
      bins way = {7};
      bins rcl_full = {8};
    }
    cp_woken: coverpoint reason iff (woken) {
      bins none = {0};
      bins mshr = {1};
      bins recall = {2};
      bins wb = {3};
      bins hseq = {4};
      bins mshr_res = {5};
      bins wbb_res = {6};
      bins way = {7};
      bins rcl_full = {8};
    }
    cp_parts: coverpoint parts iff (!woken) {
      bins one = {1};
      bins eight = {8};
    }
    x_reason_parts: cross cp_reached, cp_parts;
  endgroup

  // Every atomic operation and type by how its record ends: committed, waiting for a
  // fill already in flight, or sent back for anything else (its own fetch included)
  covergroup cg_atomic_int with function sample (bit [3:0] aop, bit [2:0] atype, int result);
    cp_aop: coverpoint aop {
      bins add = {0};
      bins smin = {1};
      bins smax = {2};
      bins umin = {3};
      bins umax = {4};
      bins and_op = {5};
      bins or_op = {6};
      bins xor_op = {7};
      bins xchg = {8};
      bins cas = {9};
    }
    cp_atype: coverpoint atype {
      bins i32 = {0};
      bins i64 = {1};
    }
    cp_result: coverpoint result {
      bins hit = {ResHit};
      bins fill_in_flight = {ResFillWait};
      bins sent_back = {ResSentBack};
    }
    x_aop_atype_result: cross cp_aop, cp_atype, cp_result;
  endgroup

  covergroup cg_atomic_fp with function sample (bit [3:0] aop, bit [2:0] atype, int result);
    cp_aop: coverpoint aop {
      bins fadd = {10};
      bins fmin = {11};
      bins fmax = {12};
    }
    cp_atype: coverpoint atype {
      bins f32 = {2};
      bins f16 = {3};
      bins bf16 = {4};
    }
    cp_result: coverpoint result {
      bins hit = {ResHit};
      bins fill_in_flight = {ResFillWait};
      bins sent_back = {ResSentBack};
    }
    x_aop_atype_result: cross cp_aop, cp_atype, cp_result;
  endgroup

  covergroup cg_maint with function sample (int command, int state);
    cp_command: coverpoint command {
      bins clean_range = {0};
      bins clean_part = {1};
      bins clean_all = {2};
      bins inval_range = {4};
      bins inval_part = {5};
      bins inval_all = {6};
      bins clean_inval_range = {8};
      bins clean_inval_part = {9};
      bins clean_inval_all = {10};
      bins way_walk = {16};
    }
    cp_state: coverpoint state {
      bins dirty = {LineDirty};
      bins clean = {LineClean};
      bins held = {LineHeld};
      bins in_flight = {LineInFlight};
    }
    x_command_state: cross cp_command, cp_state;
  endgroup

  covergroup cg_dir_host with function sample (int state, bit unique_req);
    cp_state: coverpoint state {
      bins invalid = {DirInvalid};
      bins shared = {DirShared};
      bins exclusive = {DirExclusive};
      bins grant_pending = {DirGrantPending};
      bins recall = {DirRecall};
      bins parity = {DirParity};
    }
    cp_request: coverpoint unique_req {
      bins read_shared = {0};
      bins read_unique = {1};
    }
    x_state_request: cross cp_state, cp_request;
  endgroup

  covergroup cg_dir_gpu with function sample (int state, bit scope, bit write);
    cp_state: coverpoint state {
      bins invalid = {DirInvalid};
      bins shared = {DirShared};
      bins exclusive = {DirExclusive};
      bins grant_pending = {DirGrantPending};
      bins recall = {DirRecall};
      bins parity = {DirParity};
    }
    cp_scope: coverpoint scope {
      bins gpu = {0};
      bins sys = {1};
    }
    cp_access: coverpoint write {
      bins read = {0};
      bins write = {1};
    }
    x_state_scope_access: cross cp_state, cp_scope, cp_access;
  endgroup

  // The register specification (Error log) logs REQ events as correctable and DIR,
  // MEMRD and MEMWR events as uncorrectable, so only DATA and TAG have both kinds
  covergroup cg_error_log with function sample (bit [2:0] source, bit uncorr);
    cp_event: coverpoint {source, uncorr} {
      bins req = {4'b000_0};
      bins data_correctable = {4'b001_0};
      bins data_uncorrectable = {4'b001_1};
      bins tag_correctable = {4'b010_0};
      bins tag_uncorrectable = {4'b010_1};
      bins dir = {4'b011_1};
      bins memrd = {4'b100_1};
      bins memwr = {4'b101_1};
    }
  endgroup

  covergroup cg_error_path with function sample (int path);
    cp_path: coverpoint path {
      bins read_poison = {PathReadPoison};
      bins read_err = {PathReadErr};
      bins atomic_poison = {PathAtomicPoison};
      bins atomic_err = {PathAtomicErr};
      bins ce_read_slverr = {PathCeReadSlverr};
      bins writeback_poison = {PathWritebackPoison};
      bins mem_read_err = {PathMemRead};
      bins mem_write_err = {PathMemWrite};
      bins fill_poison = {PathFillPoison};
      bins grant_poison = {PathGrantPoison};
      bins host_wb_poison = {PathHostWbPoison};
      bins hio_read_slverr = {PathHioReadSlverr};
    }
  endgroup

  covergroup cg_reconfig with function sample (int resource, bit lower, bit raise);
    cp_change: coverpoint {resource[1:0], lower, raise} {
      bins ways_shrink = {4'b00_10};
      bins ways_grow = {4'b00_01};
      bins ways_swap = {4'b00_11};
      bins hnq_lower = {4'b01_10};
      bins hnq_raise = {4'b01_01};
      bins mshr_lower = {4'b10_10};
      bins mshr_raise = {4'b10_01};
      bins wbb_lower = {4'b11_10};
      bins wbb_raise = {4'b11_01};
    }
  endgroup

  cg_operation operation_cg = new;
  cg_sendback sendback_cg = new;
  cg_wait wait_cg = new;
  cg_atomic_int atomic_int_cg = new;
  cg_atomic_fp atomic_fp_cg = new;
  cg_maint maint_cg = new;
  cg_dir_host dir_host_cg = new;
  cg_dir_gpu dir_gpu_cg = new;
  cg_error_log error_log_cg = new;
  cg_error_path error_path_cg = new;
  cg_reconfig reconfig_cg = new;

  // Port-side state

  // Size and scope of each client request in flight, by source, line and half
  typedef struct {
    bit size;
    bit scope;
    bit [3:0] aop;
    bit [2:0] atype;
  } client_info_t;
  client_info_t client_fifo[bit [47:0]][$];
  bit cp_mid[64];

  // Memory reads at the port, by half line
  int fetch_count[bit [41:0]];
  bit [41:0] fetch_half[bit [7:0]];

  // Sectors valid and partial by half line, kept from fills, writes and evictions
  bit [1:0] sector_valid[bit [41:0]];
  bit [1:0] sector_partial[bit [41:0]];

  // Host channel messages in channel order, and directory state by line
  typedef struct {
    bit [2:0] op;
    bit [40:0] line;
  } wb_msg_t;
  wb_msg_t wb_fifo[$];
  bit [1:0] dir_held[bit [40:0]];
  bit dir_pending[bit [40:0]];
  int dir_recall[bit [40:0]];

  // Open send-backs by source, id, line and half
  int open_wait[bit [52:0]];

  // Configuration as last written
  bit [15:0] part_ways[8];
  bit [23:0] part_quota[8];
  int mnt_command = -1;
  bit apb_access_phase;

  function automatic bit [47:0] client_key(int src, bit [40:0] line, bit half);
    return {src[6:0], line};
  endfunction

  function automatic bit [52:0] wait_key(rec_t rec);
    return {rec.src, rec.rid, rec.line, rec.half};
  endfunction

  function automatic bit line_fetching(bit [40:0] line);
    return fetch_count.exists({line, 1'b0}) || fetch_count.exists({line, 1'b1});
  endfunction

  function automatic int dir_state(bit [40:0] line);
    if (dir_recall.exists(line)) return DirRecall;
    if (dir_pending.exists(line)) return DirGrantPending;
    if (!dir_held.exists(line)) return DirInvalid;
    return dir_held[line] == 2'd2 ? DirExclusive : DirShared;
  endfunction

  function automatic void reset_config();
    int parts = dsy_tb_pkg::num_parts;
    int hnq = 128 / parts;
    int mshr = dsy_tb_pkg::num_mshrs / parts;
    int wbb = 16 / parts;
    if (wbb == 0) wbb = 1;
    for (int p = 0; p < 8; p++) begin
      part_ways[p] = 16'((32'h1 << dsy_tb_pkg::num_ways) - 1);
      part_quota[p] = {wbb[7:0], mshr[7:0], hnq[7:0]};
    end
    mnt_command = -1;
  endfunction

  function automatic void reset_state();
    client_fifo.delete();
    fetch_count.delete();
    fetch_half.delete();
    sector_valid.delete();
    sector_partial.delete();
    wb_fifo.delete();
    dir_held.delete();
    dir_pending.delete();
    dir_recall.delete();
    open_wait.delete();
    dir_flipped_sets.delete();
    for (int i = 0; i < 64; i++) cp_mid[i] = 1'b0;
    reset_config();
  endfunction

  initial if ($test$plusargs("fcov_off")) enabled = 1'b0;

  // Locals of an always block are static, so the work is done in automatic functions
  always @(posedge clk) begin
    if (!rst_n) reset_state();
    else if (enabled) port_events();
  end

  function automatic void port_events();

    // Client request beats
    for (int i = 0; i < dsy_tb_pkg::num_ports; i++) begin
      bit [2:0] part = cp_req_part[3*i+:3];
      if (cp_req_valid[i] && cp_req_ready[8*i+part]) begin
        if (!cp_mid[i]) begin
          bit [47:0] addr = cp_req_addr[48*i+:48];
          client_info_t info;
          info.size = cp_req_size[i];
          info.scope = cp_req_scope[i];
          info.aop = cp_req_aop[4*i+:4];
          info.atype = cp_req_atype[3*i+:3];
          client_fifo[client_key(i, addr[47:7], addr[6])].push_back(info);
        end
        cp_mid[i] = !cp_req_last[i];
      end
    end

    // Client responses with an error or poison, on the first beat
    for (int i = 0; i < dsy_tb_pkg::num_ports; i++)
      if (cp_rsp_valid[i] && cp_rsp_ready[i]) begin
        bit atomic = cp_rsp_opcode[4*i+:4] == OpcAtomic;
        if (cp_rsp_status[2*i+:2] == 2'd2)
          error_path_cg.sample(atomic ? PathAtomicPoison : PathReadPoison);
        else if (cp_rsp_status[2*i+:2] == 2'd1 && cp_rsp_opcode[4*i+:4] != OpcWrite)
          error_path_cg.sample(atomic ? PathAtomicErr : PathReadErr);
      end

    // Memory reads
    if (m_arvalid && m_arready) begin
      fetch_half[m_arid] = m_araddr[47:6];
      fetch_count[m_araddr[47:6]] = fetch_count.exists(m_araddr[47:6]) ?
          fetch_count[m_araddr[47:6]] + 1 : 1;
    end
    if (m_rvalid && m_rready && fetch_half.exists(m_rid)) begin
      bit [41:0] half = fetch_half[m_rid];
      fetch_half.delete(m_rid);
      if (fetch_count.exists(half)) begin
        fetch_count[half]--;
        if (fetch_count[half] <= 0) fetch_count.delete(half);
      end
      if (m_rresp == 2'd0 && m_ruser != 0) error_path_cg.sample(PathFillPoison);
      if (m_rresp == 2'd0) begin
        sector_valid[half] = 2'b11;
        sector_partial.delete(half);
      end else begin
        error_path_cg.sample(PathMemRead);
      end
    end

    // Memory writes: an eviction or clean leaves no partial sector to track
    if (m_awvalid && m_awready) begin
      bit [41:0] half = m_awaddr[47:6];
      sector_partial.delete(half);
      sector_valid.delete(half);
      if (m_awlen != 0) begin
        sector_partial.delete(half | 42'h1);
        sector_valid.delete(half | 42'h1);
      end
    end
    if (m_wvalid && m_wready && m_wuser != 0) error_path_cg.sample(PathWritebackPoison);
    if (m_bvalid && m_bready && m_bresp != 2'd0) error_path_cg.sample(PathMemWrite);

    // Copy-engine and host I/O read errors
    if (axi_rvalid[0] && axi_rready[0] && axi_rresp[1:0] != 2'd0) error_path_cg.sample(PathCeReadSlverr);
    if (axi_rvalid[1] && axi_rready[1] && axi_rresp[3:2] != 2'd0) error_path_cg.sample(PathHioReadSlverr);

    // Poisoned words on the host channels
    if (ho_gnt_valid && ho_gnt_ready && ho_gnt_poison != 0) error_path_cg.sample(PathGrantPoison);
    if (ho_wb_valid && ho_wb_ready && ho_wb_poison != 0) error_path_cg.sample(PathHostWbPoison);

    // Write-back channel messages, counted once each
    if (ho_wb_valid && ho_wb_ready && ho_wb_last) begin
      wb_msg_t msg;
      msg.op = ho_wb_op;
      msg.line = ho_wb_addr[47:7];
      wb_fifo.push_back(msg);
    end

    // Recalls, outstanding from the offer to their answer
    if (ho_rcl_valid && ho_rcl_ready) dir_recall[ho_rcl_addr[47:7]] = ho_rcl_op ? 2 : 1;

    // APB
    if (apb_psel && apb_penable && apb_pready && !apb_pslverr) apb_event();
  endfunction

  function automatic void apb_event();
    bit [11:0] addr = apb_paddr;
    bit busy = dsy_tb_pkg::outstanding > 0;
    int part = (addr - 12'h100) >> 4;

    if (!apb_pwrite) begin
      if (addr == RegErrInfo && apb_prdata[31]) error_log_cg.sample(apb_prdata[10:8], apb_prdata[16]);
      return;
    end

    // Commands with a legal kind and scope; one refused for BUSY is taken as well
    if (addr == RegMntCmd && apb_pwdata[1:0] != 2'd3 && apb_pwdata[3:2] != 2'd3)
      mnt_command = {apb_pwdata[1:0], apb_pwdata[3:2]};

    // Way masks and quotas, counted under traffic only
    if (addr >= 12'h100 && addr < 12'h180 && part < dsy_tb_pkg::num_parts) begin
      if (addr[3:0] == 4'h4) begin
        bit [15:0] mask = apb_pwdata[15:0] & 16'((32'h1 << dsy_tb_pkg::num_ways) - 1);
        bit removed = (part_ways[part] & ~mask) != 0;
        bit added = (mask & ~part_ways[part]) != 0;
        if (busy && (removed || added)) reconfig_cg.sample(0, removed, added);
        part_ways[part] = mask;
      end else if (addr[3:0] == 4'h8) begin
        for (int r = 0; r < 3; r++) begin
          bit [7:0] old_quota = part_quota[part][8*r+:8];
          bit [7:0] new_quota = apb_pwdata[8*r+:8];
          if (busy && new_quota != old_quota)
            reconfig_cg.sample(r + 1, new_quota < old_quota, new_quota > old_quota);
        end
        part_quota[part] = apb_pwdata[23:0];
      end
    end
  endfunction

  // Commit records, after the port events of the same edge
  always @(negedge clk) drain_records();

  function automatic void drain_records();
    while (cs_q.size() > 0) begin
      rec_t rec = cs_q.pop_front();
      if (!dsy_tb_pkg::in_reset) record(rec);
    end
  endfunction

  function automatic int classify(rec_t rec, output client_info_t info, output bit have_info,
                                  output wb_msg_t msg);
    int ports = dsy_tb_pkg::num_ports;
    have_info = 1'b0;
    info.size = 1'b0;
    info.scope = 1'b0;
    info.aop = 4'd0;
    info.atype = 3'd0;
    msg.op = 3'd0;
    msg.line = '0;

    // Client chunks take their size and scope from the request port
    if (rec.src < ports && rec.opc <= OpcAtomic) begin
      bit [47:0] key = client_key(rec.src, rec.line, rec.half);
      if (client_fifo.exists(key) && client_fifo[key].size() > 0) begin
        info = client_fifo[key][0];
        have_info = 1'b1;
        if (rec.valid) begin
          void'(client_fifo[key].pop_front());
          if (client_fifo[key].size() == 0) client_fifo.delete(key);
        end
      end
      case (rec.opc)
        OpcRead: return info.size ? OpRd64 : OpRd32;
        OpcWrite: begin
          for (int s = 0; s < 2; s++)
            if (rec.mask[32*s+:32] != 0 && rec.mask[32*s+:32] != '1) return OpWrPartial;
          return OpWrFull;
        end
        default: return OpAtomic;
      endcase
    end

    if (rec.src == ports) return rec.opc == OpcWrite ? OpCeWr : OpCeRd;
    if (rec.src == ports + 1) return rec.opc == OpcWrite ? OpHioWr : OpHioRd;
    if (rec.opc == OpcHostRs) return OpHostRs;
    if (rec.opc == OpcHostRu) return OpHostRu;
    if (rec.opc == OpcMaint) return OpMaint;

    // Completions pair with the write-back channel in channel order
    if (rec.opc == OpcCompl) begin
      if (wb_fifo.size() > 0) begin
        msg = wb_fifo[0];
        if (rec.valid && (msg.op == 3'd1 || msg.op == 3'd3 ? rec.half : 1'b1))
          void'(wb_fifo.pop_front());
      end
      return msg.op == 3'd1 || msg.op == 3'd3 ? OpWbData : OpWbCtl;
    end
    return OpRepair;
  endfunction

  function automatic void record(rec_t rec);
    client_info_t info;
    bit have_info;
    wb_msg_t msg;
    int op = classify(rec, info, have_info, msg);
    bit [41:0] half = {rec.line, rec.half};
    bit fetching = fetch_count.exists(half);
    bit line_busy = line_fetching(rec.line);
    int result;
    bit [52:0] key = wait_key(rec);
    int dstate = dir_state(rec.line);

    if (op == OpRepair) return;

    // Result of this record
    if (rec.sb_valid) begin
      if (rec.reason == ReasonMshr && line_busy) result = ResFillWait;
      else if (rec.reason == ReasonMshr && sector_partial.exists(half)) result = ResPartial;
      else result = ResSentBack;
    end else if (rec.outcome == OutError) begin
      result = ResError;
    end else if (rec.outcome == OutMiss) begin
      bit [1:0] touched = {rec.mask[63:32] != 0, rec.mask[31:0] != 0};
      if (sector_partial.exists(half) && (sector_partial[half] & touched) != 0) result = ResPartial;
      else if (fetching) result = ResMerge;
      else result = ResMiss;
    end else begin
      result = ResHit;
    end
    operation_cg.sample(op, result);

    // Wait reasons reached and woken
    if (open_wait.exists(key)) begin
      wait_cg.sample(open_wait[key], 1'b1, dsy_tb_pkg::num_parts);
      open_wait.delete(key);
    end
    if (rec.sb_valid) begin
      sendback_cg.sample(op, rec.reason);
      wait_cg.sample(rec.reason, 1'b0, dsy_tb_pkg::num_parts);
      open_wait[key] = rec.reason;
    end

    // Atomic operation and type, taken from the request port for a send-back
    if (op == OpAtomic && result != ResError && have_info) begin
      int atomic_result = result == ResHit || result == ResFillWait ? result : ResSentBack;
      if (info.atype < 3'd2) atomic_int_cg.sample(info.aop, info.atype, atomic_result);
      else atomic_fp_cg.sample(info.aop, info.atype, atomic_result);
    end

    // Directory state met by host requests and client chunks
    if (op <= OpHostRu && dir_flipped_sets.exists(int'(rec.line[10:0]))) begin
      dstate = DirParity;
      dir_flipped_sets.delete(int'(rec.line[10:0]));
    end
    if (op == OpHostRs || op == OpHostRu) dir_host_cg.sample(dstate, op == OpHostRu);
    if (have_info && op <= OpAtomic)
      dir_gpu_cg.sample(dstate, info.scope, op != OpRd32 && op != OpRd64);

    // Maintenance steps
    if (op == OpMaint && (rec.rid == 7'd1 || mnt_command >= 0)) begin
      int command = rec.rid == 7'd1 ? 16 : mnt_command;
      int state;
      // A set step is sent back WAY when fills in flight hold every way left to visit
      if (rec.sb_valid)
        state = (rec.reason == ReasonMshr || rec.reason == ReasonWay || line_busy) ? LineInFlight : -1;
      else if (line_busy) state = LineInFlight;
      else if (dstate != DirInvalid) state = LineHeld;
      else if (rec.mask[3:0] != 0) state = LineDirty;
      else state = LineClean;
      if (state >= 0) maint_cg.sample(command, state);
    end

    if (rec.valid) update_lines(rec, op, msg);
  endfunction

  // Sector and directory state after a commit
  function automatic void update_lines(rec_t rec, int op, wb_msg_t msg);
    bit [41:0] half = {rec.line, rec.half};

    if (rec.outcome == 3'd2 || rec.outcome == 3'd3) begin
      bit [1:0] valid = sector_valid.exists(half) ? sector_valid[half] : 2'b00;
      bit [1:0] partial = sector_partial.exists(half) ? sector_partial[half] : 2'b00;
      for (int s = 0; s < 2; s++)
        if (rec.mask[32*s+:32] == '1) begin
          valid[s] = 1'b1;
          partial[s] = 1'b0;
        end else if (rec.mask[32*s+:32] != 0 && !valid[s]) begin
          partial[s] = 1'b1;
        end
      sector_valid[half] = valid;
      if (partial != 0) sector_partial[half] = partial;
      else sector_partial.delete(half);
    end

    if (op == OpMaint && rec.mask[4]) begin
      for (int h = 0; h < 2; h++) begin
        sector_valid.delete({rec.line, h[0]});
        sector_partial.delete({rec.line, h[0]});
      end
    end

    // Grants pend until their GrantAck
    if (op == OpHostRs || op == OpHostRu) begin
      dir_held[rec.line] = op == OpHostRu ? 2'd2 : 2'd1;
      dir_pending[rec.line] = 1'b1;
    end

    if (op == OpWbData || op == OpWbCtl) begin
      case (msg.op)
        3'd0, 3'd1: if (op == OpWbCtl || rec.half) dir_held.delete(msg.line);
        3'd2, 3'd3:
        if (op == OpWbCtl || rec.half) begin
          if (dir_recall.exists(msg.line) && dir_recall[msg.line] == 2) dir_held[msg.line] = 2'd1;
          else dir_held.delete(msg.line);
          dir_recall.delete(msg.line);
        end
        default: dir_pending.delete(msg.line);
      endcase
    end
  endfunction

endmodule

bind dsy_tag_pipe dsy_fcov_cs u_fcov_cs (
    .clk(clk),
    .cs_valid(cs_valid),
    .cs_opc(cs_opc),
    .cs_outcome(cs_outcome),
    .cs_src(cs_src),
    .cs_rid(cs_rid),
    .cs_line(cs_line),
    .cs_half(cs_half),
    .cs_mask(cs_mask),
    .cs_sb_valid(cs_sb_valid),
    .cs_sb_reason(cs_sb_reason),
    .cs_aop(cs_aop),
    .cs_atype(cs_atype)
);

bind tb_top dsy_fcov u_fcov (
    .clk(clk),
    .rst_n(rst_n),
    .cp_req_valid(cp_req_valid),
    .cp_req_ready(cp_req_ready),
    .cp_req_opcode(cp_req_opcode),
    .cp_req_size(cp_req_size),
    .cp_req_addr(cp_req_addr),
    .cp_req_last(cp_req_last),
    .cp_req_part(cp_req_part),
    .cp_req_scope(cp_req_scope),
    .cp_req_aop(cp_req_aop),
    .cp_req_atype(cp_req_atype),
    .cp_rsp_valid(cp_rsp_valid),
    .cp_rsp_ready(cp_rsp_ready),
    .cp_rsp_status(cp_rsp_status),
    .cp_rsp_opcode(cp_rsp_opcode),
    .m_arvalid(m_arvalid),
    .m_arready(m_arready),
    .m_arid(m_arid),
    .m_araddr(m_araddr),
    .m_rvalid(m_rvalid),
    .m_rready(m_rready),
    .m_rid(m_rid),
    .m_rresp(m_rresp),
    .m_ruser(m_ruser),
    .m_awvalid(m_awvalid),
    .m_awready(m_awready),
    .m_awaddr(m_awaddr),
    .m_awlen(m_awlen),
    .m_wvalid(m_wvalid),
    .m_wready(m_wready),
    .m_wuser(m_wuser),
    .axi_rvalid({rvalid[1], rvalid[0]}),
    .axi_rready({rready[1], rready[0]}),
    .axi_rresp({rresp[1], rresp[0]}),
    .m_bvalid(m_bvalid),
    .m_bready(m_bready),
    .m_bresp(m_bresp),
    .ho_wb_valid(ho_wb_valid),
    .ho_wb_ready(ho_wb_ready),
    .ho_wb_op(ho_wb_op),
    .ho_wb_addr(ho_wb_addr),
    .ho_wb_last(ho_wb_last),
    .ho_wb_poison(ho_wb_poison),
    .ho_gnt_valid(ho_gnt_valid),
    .ho_gnt_ready(ho_gnt_ready),
    .ho_gnt_poison(ho_gnt_poison),
    .ho_rcl_valid(ho_rcl_valid),
    .ho_rcl_ready(ho_rcl_ready),
    .ho_rcl_op(ho_rcl_op),
    .ho_rcl_addr(ho_rcl_addr),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_prdata(apb_prdata),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr)
);
