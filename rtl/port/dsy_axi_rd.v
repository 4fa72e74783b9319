// AXI read path. Supported ARs are cut into chunks in arrival order, and each
// chunk takes the next reorder-buffer slot as it is cut; the slot number is
// its RID. Responses fill their slots in any order, in one RAM for data-array
// responses and one for MSHR responses so that both can be written in one
// cycle. R returns every burst in AR order from the oldest slot, and
// unsupported bursts take their place in that order with SLVERR beats. The
// 128 slots (8 KiB) cover a 256-cycle miss round trip at 32 bytes per cycle.
module dsy_axi_rd (
    clk,
    rst_n,
    intake_ok,
    part_live,
    s_arvalid,
    s_arready,
    s_arid,
    s_araddr,
    s_arlen,
    s_arsize,
    s_arburst,
    s_aruser,
    s_rvalid,
    s_rready,
    s_rid,
    s_rdata,
    s_rresp,
    s_rlast,
    rc_valid,
    rc_take,
    rc_line,
    rc_half,
    rc_mask,
    rc_part,
    rc_scope,
    rc_slot,
    da_valid,
    da_slot,
    da_data,
    da_poison,
    ms_valid,
    ms_slot,
    ms_data,
    ms_poison,
    ms_err,
    bad_valid,
    bad_addr
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter NUM_PARTS = 8;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  // Reorder buffer of half-line slots
  localparam ROB_SLOTS = 128;
  localparam SLOT_W = 7;
  localparam ARQ_DEPTH = 4;
  localparam RQ_DEPTH = 8;
  localparam SADDR_W = ADDR_W - 5;
  localparam ARQ_W = SADDR_W + 8 + PART_W + 1;
  localparam RQ_W = AXI_ID_W + 8 + 1 + 1;
  localparam ROB_W = POISON_W + HALF_W;

  input clk;
  input rst_n;
  input intake_ok;
  input [MAX_PARTS-1:0] part_live;

  // AXI read address
  input s_arvalid;
  output s_arready;
  input [AXI_ID_W-1:0] s_arid;
  input [ADDR_W-1:0] s_araddr;
  input [8-1:0] s_arlen;
  input [3-1:0] s_arsize;
  input [2-1:0] s_arburst;
  input [AXI_USER_W-1:0] s_aruser;

  // AXI read data
  output s_rvalid;
  input s_rready;
  output [AXI_ID_W-1:0] s_rid;
  output [BEAT_W-1:0] s_rdata;
  output [2-1:0] s_rresp;
  output s_rlast;

  // Read chunks for the holding register
  output rc_valid;
  input rc_take;
  output [LINE_W-1:0] rc_line;
  output rc_half;
  output [63:0] rc_mask;
  output [PART_W-1:0] rc_part;
  output rc_scope;
  output [SLOT_W-1:0] rc_slot;

  // Responses by slot
  input da_valid;
  input [SLOT_W-1:0] da_slot;
  input [HALF_W-1:0] da_data;
  input [POISON_W-1:0] da_poison;
  input ms_valid;
  input [SLOT_W-1:0] ms_slot;
  input [HALF_W-1:0] ms_data;
  input [POISON_W-1:0] ms_poison;
  input ms_err;

  // Unsupported burst accepted
  output bad_valid;
  output [ADDR_W-1:0] bad_addr;

  // Cutter
  reg c_valid_q;
  reg [SADDR_W-1:0] c_addr_q;
  reg [8:0] c_left_q;
  reg [PART_W-1:0] c_part_q;
  reg c_scope_q;

  // Reorder buffer
  reg [SLOT_W-1:0] rob_head_q;
  reg [SLOT_W-1:0] rob_tail_q;
  reg [SLOT_W:0] rob_used_q;
  reg [ROB_SLOTS-1:0] done_q;
  reg [ROB_SLOTS-1:0] from_ms_q;
  reg [ROB_SLOTS-1:0] bad_q;

  // R sequencer
  reg rs_active_q;
  reg [AXI_ID_W-1:0] rs_id_q;
  reg [8:0] rs_left_q;
  reg rs_upper_q;
  reg rs_err_q;
  reg rd_valid_q;
  reg rd_ms_q;
  reg rd_bad_q;

  // Read address intake
  wire ar_ok;
  wire arq_empty;
  wire arq_full;
  wire [ARQ_W-1:0] arq_head;
  wire rq_empty;
  wire rq_full;
  wire [RQ_W-1:0] rq_head;
  wire arready = intake_ok && !arq_full && !rq_full;
  wire ar_fire = s_arvalid && arready;

  dsy_axi_burst_check #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_ar_check (
      .addr(s_araddr[11:0]),
      .len(s_arlen),
      .size(s_arsize),
      .burst(s_arburst),
      .part(s_aruser[PART_W-1:0]),
      .part_live(part_live),
      .ok(ar_ok)
  );

  // R beat state
  wire [HALF_W-1:0] rob_d_data;
  wire [HALF_W-1:0] rob_m_data;
  wire [POISON_W-1:0] rob_d_poison;
  wire [POISON_W-1:0] rob_m_poison;
  wire r_valid = rs_active_q && (rs_err_q || rd_valid_q);
  wire r_fire = r_valid && s_rready;
  wire r_last = (rs_left_q == 9'd1);
  wire slot_end = r_fire && !rs_err_q && (rs_upper_q || r_last);
  wire rq_pop = (!rs_active_q || (r_fire && r_last)) && !rq_empty;

  // Chunk cutting
  wire c_two = !c_addr_q[0] && (c_left_q != 9'd1);
  wire [8:0] c_beats = c_two ? 9'd2 : 9'd1;
  wire c_done = (c_left_q == c_beats);
  wire rob_full = (rob_used_q == ROB_SLOTS[SLOT_W:0]);
  wire cut = c_valid_q && rc_take;
  wire ar_pop = (!c_valid_q || (cut && c_done)) && !arq_empty;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(ARQ_DEPTH+1)-1:0] arq_count;
  wire [$clog2(RQ_DEPTH+1)-1:0] rq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dsy_fifo #(
      .DEPTH(ARQ_DEPTH),
      .WIDTH(ARQ_W)
  ) u_ar_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(ar_fire && ar_ok),
      .push_data({s_araddr[ADDR_W-1:5], s_arlen, s_aruser[PART_W-1:0], s_aruser[PART_W]}),
      .pop(ar_pop),
      .pop_data(arq_head),
      .empty(arq_empty),
      .full(arq_full),
      .count(arq_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
      c_addr_q  <= {SADDR_W{1'b0}};
      c_left_q  <= 9'd0;
      c_part_q  <= {PART_W{1'b0}};
      c_scope_q <= 1'b0;
    end else if (ar_pop) begin
      c_valid_q <= 1'b1;
      c_addr_q  <= arq_head[ARQ_W-1:8+PART_W+1];
      c_left_q  <= {1'b0, arq_head[PART_W+1+:8]} + 9'd1;
      c_part_q  <= arq_head[1+:PART_W];
      c_scope_q <= arq_head[0];
    end else if (cut) begin
      c_valid_q <= !c_done;
      c_addr_q  <= c_addr_q + {{(SADDR_W - 2) {1'b0}}, c_beats[1:0]};
      c_left_q  <= c_left_q - c_beats;
    end
  end

  // Bursts in AR order for the R sequencer, unsupported ones included
  dsy_fifo #(
      .DEPTH(RQ_DEPTH),
      .WIDTH(RQ_W)
  ) u_r_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(ar_fire),
      .push_data({s_arid, s_arlen, s_araddr[5], !ar_ok}),
      .pop(rq_pop),
      .pop_data(rq_head),
      .empty(rq_empty),
      .full(rq_full),
      .count(rq_count)
  );

  // R beats

  // The next slot is read from its RAM as the current one sends its last beat
  wire [SLOT_W-1:0] next_slot = slot_end ? rob_head_q + 1'b1 : rob_head_q;
  wire rob_read = done_q[next_slot] && (slot_end || !rd_valid_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_active_q <= 1'b0;
      rs_id_q <= {AXI_ID_W{1'b0}};
      rs_left_q <= 9'd0;
      rs_upper_q <= 1'b0;
      rs_err_q <= 1'b0;
    end else if (rq_pop) begin
      rs_active_q <= 1'b1;
      rs_id_q <= rq_head[RQ_W-1:10];
      rs_left_q <= {1'b0, rq_head[9:2]} + 9'd1;
      rs_upper_q <= rq_head[1];
      rs_err_q <= rq_head[0];
    end else if (r_fire) begin
      rs_active_q <= !r_last;
      rs_left_q   <= rs_left_q - 9'd1;
      rs_upper_q  <= !rs_upper_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_ms_q <= 1'b0;
      rd_bad_q <= 1'b0;
    end else begin
      if (rob_read) begin
        rd_valid_q <= 1'b1;
        rd_ms_q <= from_ms_q[next_slot];
        rd_bad_q <= bad_q[next_slot];
      end else if (slot_end) begin
        rd_valid_q <= 1'b0;
      end
    end
  end

  // Reorder-buffer slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_head_q <= {SLOT_W{1'b0}};
      rob_tail_q <= {SLOT_W{1'b0}};
      rob_used_q <= {(SLOT_W + 1) {1'b0}};
      done_q <= {ROB_SLOTS{1'b0}};
      from_ms_q <= {ROB_SLOTS{1'b0}};
      bad_q <= {ROB_SLOTS{1'b0}};
    end else begin
      if (cut) begin
        rob_tail_q <= rob_tail_q + 1'b1;
      end
      if (slot_end) begin
        rob_head_q <= rob_head_q + 1'b1;
        done_q[rob_head_q] <= 1'b0;
      end
      rob_used_q <= rob_used_q + {{SLOT_W{1'b0}}, cut} - {{SLOT_W{1'b0}}, slot_end};
      if (da_valid) begin
        done_q[da_slot] <= 1'b1;
        from_ms_q[da_slot] <= 1'b0;
        bad_q[da_slot] <= 1'b0;
      end
      if (ms_valid) begin
        done_q[ms_slot] <= 1'b1;
        from_ms_q[ms_slot] <= 1'b1;
        bad_q[ms_slot] <= ms_err;
      end
    end
  end

  dsy_ram_1r1w #(
      .DEPTH(ROB_SLOTS),
      .WIDTH(ROB_W)
  ) u_rob_da (
      .clk(clk),
      .we(da_valid),
      .waddr(da_slot),
      .wdata({da_poison, da_data}),
      .re(rob_read),
      .raddr(next_slot),
      .rdata({rob_d_poison, rob_d_data})
  );

  dsy_ram_1r1w #(
      .DEPTH(ROB_SLOTS),
      .WIDTH(ROB_W)
  ) u_rob_ms (
      .clk(clk),
      .we(ms_valid),
      .waddr(ms_slot),
      .wdata({ms_poison, ms_data}),
      .re(rob_read),
      .raddr(next_slot),
      .rdata({rob_m_poison, rob_m_data})
  );

  // Beat formatting
  wire [HALF_W-1:0] half_data = rd_ms_q ? rob_m_data : rob_d_data;
  wire [POISON_W-1:0] half_poison = rd_ms_q ? rob_m_poison : rob_d_poison;
  wire [3:0] beat_poison = rs_upper_q ? half_poison[7:4] : half_poison[3:0];
  wire [BEAT_W-1:0] beat_data = rs_upper_q ? half_data[HALF_W-1:BEAT_W] : half_data[BEAT_W-1:0];
  wire beat_bad = rs_err_q || rd_bad_q || (beat_poison != 4'd0);

  // Outputs
  assign s_arready = arready;
  assign s_rvalid = r_valid;
  assign s_rid = rs_id_q;
  assign s_rdata = rs_err_q ? {BEAT_W{1'b0}} : beat_data;
  assign s_rresp = (r_valid && beat_bad) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign s_rlast = r_last;
  assign rc_valid = c_valid_q && !rob_full;
  assign rc_line = c_addr_q[SADDR_W-1:2];
  assign rc_half = c_addr_q[1];
  assign rc_mask = c_two ? {64{1'b1}} : c_addr_q[0] ? {{32{1'b1}}, 32'd0} : {32'd0, {32{1'b1}}};
  assign rc_part = c_part_q;
  assign rc_scope = c_scope_q;
  assign rc_slot = rob_tail_q;
  assign bad_valid = ar_fire && !ar_ok;
  assign bad_addr = s_araddr;

endmodule
