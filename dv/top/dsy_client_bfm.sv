// Client port driver and monitor
module dsy_client_bfm #(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    output logic req_valid,
    input logic [7:0] req_ready,
    output logic [3:0] req_opcode,
    output logic req_size,
    output logic [47:0] req_addr,
    output logic [63:0] req_mask,
    output logic [255:0] req_data,
    output logic req_last,
    output logic [2:0] req_part,
    output logic req_scope,
    output logic [1:0] req_order,
    output logic [7:0] req_cid,
    output logic [7:0] req_tag,
    output logic [3:0] req_aop,
    output logic [2:0] req_atype,
    input logic rsp_valid,
    output logic rsp_ready,
    input logic [255:0] rsp_data,
    input logic [1:0] rsp_status,
    input logic [3:0] rsp_poison,
    input logic rsp_last,
    input logic [3:0] rsp_opcode,
    input logic [7:0] rsp_cid,
    input logic [7:0] rsp_tag,
    input logic [1:0] rsp_order
);
  import dsy_tb_pkg::*;

  dsy_req cur;
  int beat;
  bit tag_busy[256];
  int num_out;

  // Held response beat, for the stability check
  logic held;
  logic [255:0] held_data;
  logic [7:0] held_cid;
  logic [7:0] held_tag;
  logic [1:0] held_status;

  task automatic drive_beat(dsy_req r, int b);
    req_valid <= 1'b1;
    req_opcode <= r.opcode;
    req_size <= r.size;
    req_addr <= r.addr;
    req_mask <= (r.opcode == REQ_WRITE) ? {32'b0, r.beat_mask[b]} : r.mask;
    req_data <= r.beat_data[b];
    req_last <= (r.opcode != REQ_WRITE) || !r.size || b == 1;
    req_part <= r.part;
    req_scope <= r.scope;
    req_order <= r.order;
    req_cid <= r.cid;
    req_tag <= r.tag;
    req_aop <= r.aop;
    req_atype <= r.atype;
  endtask

  function automatic int free_tag();
    int t = $urandom % 256;
    for (int i = 0; i < 256; i++) if (!tag_busy[(t+i)%256]) return (t + i) % 256;
    return -1;
  endfunction

  // Request driver
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      req_last  <= 1'b0;
      cur = null;
      beat = 0;
      num_out = 0;
      foreach (tag_busy[i]) tag_busy[i] = 0;
    end else begin
      if (req_valid && req_ready[req_part]) begin
        if (beat == 0) sb_client_accept(cur);
        if (cur.opcode == REQ_WRITE && cur.size && beat == 0) begin
          beat = 1;
          drive_beat(cur, 1);
        end else begin
          cur  = null;
          beat = 0;
          req_valid <= 1'b0;
        end
      end
      if (cur == null && cp_req_q[PORT].size() > 0 && num_out < cp_max_outstanding) begin
        automatic int t = free_tag();
        if (t >= 0) begin
          cur = cp_req_q[PORT].pop_front();
          in_hand++;
          in_hand_part[cur.part]++;
          cur.tag = 8'(t);
          cur.cid = 8'($urandom);
          tag_busy[t] = 1;
          num_out++;
          beat = 0;
          drive_beat(cur, 0);
        end
      end
    end
  end

  // Response monitor
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_ready <= 1'b0;
      held <= 1'b0;
    end else begin
      if ($isunknown(rsp_valid)) sb_fail($sformatf("port %0d response valid unknown", PORT));
      if (held && (!rsp_valid || rsp_data != held_data || rsp_cid != held_cid ||
                   rsp_tag != held_tag || rsp_status != held_status))
        sb_fail($sformatf("port %0d response beat changed while not taken", PORT));
      held <= rsp_valid && !rsp_ready;
      held_data <= rsp_data;
      held_cid <= rsp_cid;
      held_tag <= rsp_tag;
      held_status <= rsp_status;
      if (rsp_valid && rsp_ready) begin
        cp_rsp_t b;
        b.cyc = cycle;
        b.port = PORT;
        b.data = rsp_data;
        b.status = rsp_status;
        b.poison = rsp_poison;
        b.last = rsp_last;
        b.opcode = rsp_opcode;
        b.cid = rsp_cid;
        b.tag = rsp_tag;
        b.order = rsp_order;
        cp_rsp_q.push_back(b);
        if (rsp_last) begin
          tag_busy[rsp_tag] = 0;
          num_out--;
        end
      end
      rsp_ready <= ($urandom % 100) < cp_rsp_ready_pct[PORT];
    end
  end

endmodule
