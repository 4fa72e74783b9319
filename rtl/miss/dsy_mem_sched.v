// Memory-port scheduler. Reads wait in per-partition linked lists with one slot per read
// ID, and writes in per-partition FIFOs with one place per write-back entry, so neither
// input is ever refused. One command a cycle is granted by the weighted fair scheduler at one unit
// per 64-byte beat, and it reaches the AR or AW queue two cycles later. W data is read from
// the write-back buffer in AW order, and R and B pass straight through to their owners.
module dsy_mem_sched (
    clk,
    rst_n,
    cfg_mem_weight,
    rd_valid,
    rd_ready,
    rd_id,
    rd_line,
    rd_half,
    rd_part,
    mr_valid,
    mr_ready,
    mr_id,
    mr_data,
    mr_poison,
    mr_err,
    wr_valid,
    wr_ready,
    wr_idx,
    wr_id,
    wr_line,
    wr_halves,
    wr_part,
    wd_rd_valid,
    wd_rd_idx,
    wd_rd_half,
    wd_data,
    wd_strb,
    wd_poison,
    wd_done_valid,
    wd_done_idx,
    b_valid,
    b_id,
    b_err,
    m_awvalid,
    m_awready,
    m_awid,
    m_awaddr,
    m_awlen,
    m_awsize,
    m_awburst,
    m_wvalid,
    m_wready,
    m_wdata,
    m_wstrb,
    m_wuser,
    m_wlast,
    m_bvalid,
    m_bready,
    m_bid,
    m_bresp,
    m_arvalid,
    m_arready,
    m_arid,
    m_araddr,
    m_arlen,
    m_arsize,
    m_arburst,
    m_rvalid,
    m_rready,
    m_rid,
    m_rdata,
    m_rresp,
    m_ruser,
    m_rlast,
    st_rbeat_valid,
    st_rbeat_part,
    st_wbeat_valid,
    st_wbeat_part
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter NUM_PARTS = 8;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  // Clock and reset
  input clk;
  input rst_n;

  // Configuration
  input [MAX_PARTS*WEIGHT_W-1:0] cfg_mem_weight;

  // Read commands
  input rd_valid;
  output rd_ready;
  // Read IDs are the MSHR index and half, so builds with fewer MSHRs leave the top bits zero
  /* verilator lint_off UNUSEDSIGNAL */
  input [MEM_ID_W-1:0] rd_id;
  /* verilator lint_on UNUSEDSIGNAL */
  input [LINE_W-1:0] rd_line;
  input rd_half;
  input [PART_W-1:0] rd_part;
  output mr_valid;
  input mr_ready;
  output [MEM_ID_W-1:0] mr_id;
  output [MEM_DATA_W-1:0] mr_data;
  output [POISON_W-1:0] mr_poison;
  output mr_err;

  // Write commands
  input wr_valid;
  output wr_ready;
  input [WBB_W-1:0] wr_idx;
  input [MEM_ID_W-1:0] wr_id;
  input [LINE_W-1:0] wr_line;
  input [2-1:0] wr_halves;
  input [PART_W-1:0] wr_part;
  output wd_rd_valid;
  output [WBB_W-1:0] wd_rd_idx;
  output wd_rd_half;
  input [MEM_DATA_W-1:0] wd_data;
  input [64-1:0] wd_strb;
  input [POISON_W-1:0] wd_poison;
  output wd_done_valid;
  output [WBB_W-1:0] wd_done_idx;
  output b_valid;
  output [MEM_ID_W-1:0] b_id;
  output b_err;

  // Memory AXI master
  output m_awvalid;
  input m_awready;
  output [MEM_ID_W-1:0] m_awid;
  output [ADDR_W-1:0] m_awaddr;
  output [8-1:0] m_awlen;
  output [3-1:0] m_awsize;
  output [2-1:0] m_awburst;
  output m_wvalid;
  input m_wready;
  output [MEM_DATA_W-1:0] m_wdata;
  output [64-1:0] m_wstrb;
  output [POISON_W-1:0] m_wuser;
  output m_wlast;
  input m_bvalid;
  output m_bready;
  input [MEM_ID_W-1:0] m_bid;
  input [2-1:0] m_bresp;
  output m_arvalid;
  input m_arready;
  output [MEM_ID_W-1:0] m_arid;
  output [ADDR_W-1:0] m_araddr;
  output [8-1:0] m_arlen;
  output [3-1:0] m_arsize;
  output [2-1:0] m_arburst;
  input m_rvalid;
  output m_rready;
  input [MEM_ID_W-1:0] m_rid;
  input [MEM_DATA_W-1:0] m_rdata;
  input [2-1:0] m_rresp;
  input [POISON_W-1:0] m_ruser;
  // Reads are single beats, so RLAST carries nothing
  /* verilator lint_off UNUSEDSIGNAL */
  input m_rlast;
  /* verilator lint_on UNUSEDSIGNAL */

  // Statistics
  output st_rbeat_valid;
  output [PART_W-1:0] st_rbeat_part;
  output st_wbeat_valid;
  output [PART_W-1:0] st_wbeat_part;


  localparam SLOT_W = MSHR_W + 1;
  localparam COST_W = 2;
  localparam AR_DEPTH = 4;
  localparam AW_DEPTH = 4;
  localparam WJOB_DEPTH = 4;
  localparam WDAT_DEPTH = 4;
  localparam AR_FIFO_W = MEM_ID_W + LINE_W + 1 + PART_W;
  localparam AW_FIFO_W = MEM_ID_W + LINE_W + 2;
  localparam WJOB_FIFO_W = WBB_W + 2 + PART_W;
  localparam WDAT_FIFO_W = MEM_DATA_W + HALF_BYTES + POISON_W + 1 + PART_W;
  localparam AR_CNT_W = $clog2(AR_DEPTH + 1);
  localparam AW_CNT_W = $clog2(AW_DEPTH + 1);
  localparam WJOB_CNT_W = $clog2(WJOB_DEPTH + 1);
  localparam WDAT_CNT_W = $clog2(WDAT_DEPTH + 1);
  localparam WQ_CNT_W = $clog2(WBB_ENTRIES + 1);


  // Inputs open once reset is over
  reg open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // The readies and the AXI valids are also gated by the reset itself. A reset that is
  // already low when simulation starts gives no falling edge, so the flops clear only at
  // the first clock edge, and the ports must read idle before it as well.
  wire port_open = open_q & rst_n;
  wire rd_take = rd_valid & port_open;
  wire wr_take = wr_valid & port_open;

  // Read queues: one slot per read ID, and a linked list of slots per partition. A grant
  // pops its list the cycle after, and the line leaves the slot RAM the cycle after that.
  localparam SLOTS = 2 * NUM_MSHRS;
  localparam LIST_CNT_W = SLOT_W + 1;

  wire grant_any;
  wire grant_write;
  reg [PART_W-1:0] grant_part;
  wire rd_grant = grant_any & ~grant_write;

  reg [SLOT_W-1:0] next_q[0:SLOTS-1];
  reg [SLOT_W-1:0] head_q[0:MAX_PARTS-1];
  reg [SLOT_W-1:0] tail_q[0:MAX_PARTS-1];
  reg [LIST_CNT_W-1:0] list_cnt_q[0:MAX_PARTS-1];
  reg [LIST_CNT_W-1:0] wait_cnt_q[0:MAX_PARTS-1];
  reg pop_valid_q;
  reg [PART_W-1:0] pop_part_q;
  reg rq_out_valid_q;
  reg [SLOT_W-1:0] rq_out_slot_q;
  reg [PART_W-1:0] rq_out_part_q;

  wire [SLOT_W-1:0] push_slot = rd_id[SLOT_W-1:0];
  wire [SLOT_W-1:0] pop_slot = head_q[pop_part_q];
  wire [SLOT_W-1:0] pop_next = next_q[pop_slot];
  wire push_list_empty = (list_cnt_q[rd_part] == {LIST_CNT_W{1'b0}});
  wire push_list_drains = pop_valid_q && (pop_part_q == rd_part) &&
      (list_cnt_q[rd_part] == {{(LIST_CNT_W - 1) {1'b0}}, 1'b1});
  reg [MAX_PARTS-1:0] rd_pending;

  always @(*) begin : b_pending
    integer p;

    for (p = 0; p < MAX_PARTS; p = p + 1) begin
      rd_pending[p] = (wait_cnt_q[p] != {LIST_CNT_W{1'b0}});
    end
  end

  always @(posedge clk or negedge rst_n) begin : b_lists
    integer p;

    if (!rst_n) begin
      for (p = 0; p < MAX_PARTS; p = p + 1) begin
        head_q[p] <= {SLOT_W{1'b0}};
        tail_q[p] <= {SLOT_W{1'b0}};
        list_cnt_q[p] <= {LIST_CNT_W{1'b0}};
        wait_cnt_q[p] <= {LIST_CNT_W{1'b0}};
      end
      pop_valid_q <= 1'b0;
      pop_part_q <= {PART_W{1'b0}};
      rq_out_valid_q <= 1'b0;
      rq_out_slot_q <= {SLOT_W{1'b0}};
      rq_out_part_q <= {PART_W{1'b0}};
    end else begin
      for (p = 0; p < MAX_PARTS; p = p + 1) begin
        wait_cnt_q[p] <= wait_cnt_q[p]
          + {{(LIST_CNT_W - 1) {1'b0}}, rd_take && (rd_part == p[PART_W-1:0])}
          - {{(LIST_CNT_W - 1) {1'b0}}, rd_grant && (grant_part == p[PART_W-1:0])};
        list_cnt_q[p] <= list_cnt_q[p]
          + {{(LIST_CNT_W - 1) {1'b0}}, rd_take && (rd_part == p[PART_W-1:0])}
          - {{(LIST_CNT_W - 1) {1'b0}}, pop_valid_q && (pop_part_q == p[PART_W-1:0])};
      end

      // A read pushed into a list that is empty, or emptied by this pop, becomes its head
      if (pop_valid_q) begin
        head_q[pop_part_q] <= pop_next;
      end
      if (rd_take) begin
        tail_q[rd_part] <= push_slot;
        if (push_list_empty || push_list_drains) begin
          head_q[rd_part] <= push_slot;
        end
      end

      pop_valid_q <= rd_grant;
      pop_part_q <= grant_part;
      rq_out_valid_q <= pop_valid_q;
      rq_out_slot_q <= pop_slot;
      rq_out_part_q <= pop_part_q;
    end
  end

  always @(posedge clk) begin
    if (rd_take && !push_list_empty && !push_list_drains) begin
      next_q[tail_q[rd_part]] <= push_slot;
    end
  end

  wire [LINE_W:0] slot_rdata;

  dsy_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(LINE_W + 1)
  ) u_slot_ram (
      .clk(clk),
      .we(rd_take),
      .waddr(push_slot),
      .wdata({rd_line, rd_half}),
      .re(pop_valid_q),
      .raddr(pop_slot),
      .rdata(slot_rdata)
  );

  wire rq_out_valid = rq_out_valid_q;
  wire [SLOT_W-1:0] rq_out_slot = rq_out_slot_q;
  wire [PART_W-1:0] rq_out_part = rq_out_part_q;
  wire [LINE_W-1:0] rq_out_line = slot_rdata[LINE_W:1];
  wire rq_out_half = slot_rdata[0];

  // Write queues, one place per write-back entry in every partition
  wire [MAX_PARTS-1:0] wq_empty;
  wire [MAX_PARTS-1:0] wq_pop;
  wire [MAX_PARTS*(WBB_W+1)-1:0] wq_head;

  genvar gp;
  generate
    for (gp = 0; gp < MAX_PARTS; gp = gp + 1) begin : g_wq
      localparam [PART_W-1:0] PART = gp;
      // Each write-back entry has a place in every partition's queue, so the queue never fills
      /* verilator lint_off UNUSEDSIGNAL */
      wire wq_full;
      wire [WQ_CNT_W-1:0] wq_count;
      /* verilator lint_on UNUSEDSIGNAL */

      dsy_fifo #(
          .DEPTH(WBB_ENTRIES),
          .WIDTH(WBB_W + 1)
      ) u_wq (
          .clk(clk),
          .rst_n(rst_n),
          .push(wr_take && (wr_part == PART)),
          .push_data({wr_idx, wr_halves == 2'b11}),
          .pop(wq_pop[gp]),
          .pop_data(wq_head[gp*(WBB_W+1)+:WBB_W+1]),
          .empty(wq_empty[gp]),
          .full(wq_full),
          .count(wq_count)
      );
    end
  endgenerate

  // Write commands by write-back entry
  reg [MEM_ID_W-1:0] wcmd_id_q[0:WBB_ENTRIES-1];
  reg [LINE_W-1:0] wcmd_line_q[0:WBB_ENTRIES-1];
  reg [1:0] wcmd_halves_q[0:WBB_ENTRIES-1];

  always @(posedge clk) begin
    if (wr_take) begin
      wcmd_id_q[wr_idx] <= wr_id;
      wcmd_line_q[wr_idx] <= wr_line;
      wcmd_halves_q[wr_idx] <= wr_halves;
    end
  end

  // Room downstream, counting grants still on their way
  reg rd_stage_q;
  reg wr_stage_q;
  reg [WBB_W-1:0] wr_stage_idx_q;
  reg [PART_W-1:0] wr_stage_part_q;
  wire [AR_CNT_W-1:0] ar_count;
  wire [AW_CNT_W-1:0] aw_count;
  wire [WJOB_CNT_W-1:0] wjob_count;
  wire [WDAT_CNT_W-1:0] wdat_count;
  reg wrd_valid_q;

  wire ar_room = ({1'b0, ar_count} + {{AR_CNT_W{1'b0}}, rd_stage_q} + {{AR_CNT_W{1'b0}}, rq_out_valid})
      < AR_DEPTH[AR_CNT_W:0];
  wire aw_room = ({1'b0, aw_count} + {{AW_CNT_W{1'b0}}, wr_stage_q}) < AW_DEPTH[AW_CNT_W:0];
  wire wjob_room = ({1'b0, wjob_count} + {{WJOB_CNT_W{1'b0}}, wr_stage_q}) < WJOB_DEPTH[WJOB_CNT_W:0];
  wire wdat_room = ({1'b0, wdat_count} + {{WDAT_CNT_W{1'b0}}, wrd_valid_q}) < WDAT_DEPTH[WDAT_CNT_W:0];

  // Eligibility, and read or write within a partition
  reg [MAX_PARTS-1:0] prefer_write_q;
  wire [MAX_PARTS-1:0] part_built = {MAX_PARTS{1'b1}} >> (MAX_PARTS - NUM_PARTS);
  wire [MAX_PARTS-1:0] rd_elig = rd_pending & part_built & {MAX_PARTS{ar_room}};
  wire [MAX_PARTS-1:0] wr_elig = ~wq_empty & part_built & {MAX_PARTS{aw_room & wjob_room}};
  wire [MAX_PARTS-1:0] pick_write = wr_elig & (~rd_elig | prefer_write_q);
  wire [MAX_PARTS-1:0] can_go = rd_elig | wr_elig;

  // Every backlogged partition requests, even when the queue its command needs is full. The
  // granted one then waits for room and nobody is served, because a partition skipped for
  // want of room would lose its place and the shares would drift.
  wire [MAX_PARTS-1:0] sched_req = (rd_pending | ~wq_empty) & part_built;
  reg [MAX_PARTS*COST_W-1:0] sched_cost;

  always @(*) begin : b_cost
    integer p;

    for (p = 0; p < MAX_PARTS; p = p + 1) begin
      sched_cost[p*COST_W+:COST_W] = (pick_write[p] && wq_head[p*(WBB_W+1)]) ? 2'd2 : 2'd1;
    end
  end

  // Fair share of the port
  wire [MAX_PARTS-1:0] sched_gnt;

  dsy_wfq #(
      .N(MAX_PARTS),
      .COST_W(COST_W)
  ) u_wfq (
      .clk(clk),
      .rst_n(rst_n),
      .req(sched_req),
      .cost(sched_cost),
      .weight(cfg_mem_weight),
      .gnt(sched_gnt),
      .take(grant_any)
  );

  reg [WBB_W-1:0] grant_widx;

  always @(*) begin : b_grant
    integer p;

    grant_part = {PART_W{1'b0}};
    grant_widx = {WBB_W{1'b0}};
    for (p = 0; p < MAX_PARTS; p = p + 1) begin
      grant_part = grant_part | ({PART_W{sched_gnt[p]}} & p[PART_W-1:0]);
      grant_widx = grant_widx | ({WBB_W{sched_gnt[p]}} & wq_head[p*(WBB_W+1)+1+:WBB_W]);
    end
  end

  assign grant_any = |(sched_gnt & can_go);
  assign grant_write = |(sched_gnt & pick_write);
  assign wq_pop = sched_gnt & pick_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_write_q <= {MAX_PARTS{1'b0}};
      rd_stage_q <= 1'b0;
      wr_stage_q <= 1'b0;
      wr_stage_idx_q <= {WBB_W{1'b0}};
      wr_stage_part_q <= {PART_W{1'b0}};
    end else begin
      prefer_write_q <= (prefer_write_q & ~(sched_gnt & can_go)) | (sched_gnt & can_go & ~pick_write);
      rd_stage_q <= grant_any & ~grant_write;
      wr_stage_q <= grant_write;
      wr_stage_idx_q <= grant_widx;
      wr_stage_part_q <= grant_part;
    end
  end

  // AR queue
  wire ar_empty;
  // Credits bound every push, so the full flag is left to the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  wire ar_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AR_FIFO_W-1:0] ar_head;
  wire ar_fire = m_arvalid & m_arready;

  dsy_fifo #(
      .DEPTH(AR_DEPTH),
      .WIDTH(AR_FIFO_W)
  ) u_ar_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(rq_out_valid),
      .push_data({
        {(MEM_ID_W - SLOT_W) {1'b0}}, rq_out_slot, rq_out_line, rq_out_half, rq_out_part
      }),
      .pop(ar_fire),
      .pop_data(ar_head),
      .empty(ar_empty),
      .full(ar_full),
      .count(ar_count)
  );

  // AW queue and the W jobs in the same order
  wire aw_empty;
  // Credits bound every push, so the full flag is left to the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  wire aw_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AW_FIFO_W-1:0] aw_head;
  wire aw_fire = m_awvalid & m_awready;
  wire [1:0] stage_halves = wcmd_halves_q[wr_stage_idx_q];
  wire wjob_empty;
  // Credits bound every push, so the full flag is left to the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  wire wjob_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WJOB_FIFO_W-1:0] wjob_head;
  wire wjob_pop;

  dsy_fifo #(
      .DEPTH(AW_DEPTH),
      .WIDTH(AW_FIFO_W)
  ) u_aw_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(wr_stage_q),
      .push_data({wcmd_id_q[wr_stage_idx_q], wcmd_line_q[wr_stage_idx_q], stage_halves}),
      .pop(aw_fire),
      .pop_data(aw_head),
      .empty(aw_empty),
      .full(aw_full),
      .count(aw_count)
  );

  dsy_fifo #(
      .DEPTH(WJOB_DEPTH),
      .WIDTH(WJOB_FIFO_W)
  ) u_wjob_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(wr_stage_q),
      .push_data({wr_stage_idx_q, stage_halves, wr_stage_part_q}),
      .pop(wjob_pop),
      .pop_data(wjob_head),
      .empty(wjob_empty),
      .full(wjob_full),
      .count(wjob_count)
  );

  // W beats read from the write-back buffer
  reg beat_two_q;
  reg wrd_last_q;
  reg [WBB_W-1:0] wrd_idx_q;
  reg [PART_W-1:0] wrd_part_q;
  wire [WBB_W-1:0] job_idx = wjob_head[PART_W+2+:WBB_W];
  wire [1:0] job_halves = wjob_head[PART_W+:2];
  wire [PART_W-1:0] job_part = wjob_head[0+:PART_W];
  wire beat_read = ~wjob_empty & wdat_room;
  wire beat_last = beat_two_q | (job_halves != 2'b11);

  assign wjob_pop = beat_read & beat_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_two_q  <= 1'b0;
      wrd_valid_q <= 1'b0;
      wrd_last_q  <= 1'b0;
      wrd_idx_q   <= {WBB_W{1'b0}};
      wrd_part_q  <= {PART_W{1'b0}};
    end else begin
      if (beat_read) begin
        beat_two_q <= ~beat_last;
      end
      wrd_valid_q <= beat_read;
      wrd_last_q  <= beat_last;
      wrd_idx_q   <= job_idx;
      wrd_part_q  <= job_part;
    end
  end

  // W queue
  wire wdat_empty;
  // Credits bound every push, so the full flag is left to the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  wire wdat_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WDAT_FIFO_W-1:0] wdat_head;
  wire w_fire = m_wvalid & m_wready;

  dsy_fifo #(
      .DEPTH(WDAT_DEPTH),
      .WIDTH(WDAT_FIFO_W)
  ) u_wdat_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(wrd_valid_q),
      .push_data({wd_data, wd_strb, wd_poison, wrd_last_q, wrd_part_q}),
      .pop(w_fire),
      .pop_data(wdat_head),
      .empty(wdat_empty),
      .full(wdat_full),
      .count(wdat_count)
  );

  // B to the write-back buffer, statistics
  reg b_valid_q;
  reg [MEM_ID_W-1:0] b_id_q;
  reg b_err_q;
  reg st_rbeat_valid_q;
  reg [PART_W-1:0] st_rbeat_part_q;
  reg st_wbeat_valid_q;
  reg [PART_W-1:0] st_wbeat_part_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_id_q <= {MEM_ID_W{1'b0}};
      b_err_q <= 1'b0;
      st_rbeat_valid_q <= 1'b0;
      st_rbeat_part_q <= {PART_W{1'b0}};
      st_wbeat_valid_q <= 1'b0;
      st_wbeat_part_q <= {PART_W{1'b0}};
    end else begin
      b_valid_q <= m_bvalid & port_open;
      b_id_q <= m_bid;
      b_err_q <= (m_bresp != AXI_RESP_OKAY);
      st_rbeat_valid_q <= ar_fire;
      st_rbeat_part_q <= ar_head[0+:PART_W];
      st_wbeat_valid_q <= w_fire;
      st_wbeat_part_q <= wdat_head[0+:PART_W];
    end
  end

  // Command inputs
  assign rd_ready = port_open;
  assign wr_ready = port_open;

  // R to the MSHR file
  assign mr_valid = m_rvalid & port_open;
  assign m_rready = mr_ready & port_open;
  assign mr_id = m_rid;
  assign mr_data = m_rdata;
  assign mr_poison = m_ruser;
  assign mr_err = (m_rresp != AXI_RESP_OKAY);

  // W data requests and completions
  assign wd_rd_valid = beat_read;
  assign wd_rd_idx = job_idx;
  assign wd_rd_half = beat_two_q | ~job_halves[0];
  assign wd_done_valid = wrd_valid_q & wrd_last_q;
  assign wd_done_idx = wrd_idx_q;
  assign b_valid = b_valid_q;
  assign b_id = b_id_q;
  assign b_err = b_err_q;

  // AR channel
  assign m_arvalid = ~ar_empty & rst_n;
  assign m_arid = ar_head[AR_FIFO_W-1-:MEM_ID_W];
  assign m_araddr = {ar_head[PART_W+1+:LINE_W], ar_head[PART_W], {(ADDR_W - LINE_W - 1) {1'b0}}};
  assign m_arlen = 8'd0;
  assign m_arsize = 3'd6;
  assign m_arburst = AXI_BURST_INCR;

  // AW channel: two beats cover the line, one beat covers the half that has strobes
  wire [1:0] aw_halves = aw_head[1:0];

  assign m_awvalid = ~aw_empty & rst_n;
  assign m_awid = aw_head[AW_FIFO_W-1-:MEM_ID_W];
  assign m_awaddr = {aw_head[2+:LINE_W], aw_halves == 2'b10, {(ADDR_W - LINE_W - 1) {1'b0}}};
  assign m_awlen = {7'd0, aw_halves == 2'b11};
  assign m_awsize = 3'd6;
  assign m_awburst = AXI_BURST_INCR;

  // W channel
  assign m_wvalid = ~wdat_empty & rst_n;
  assign m_wdata = wdat_head[WDAT_FIFO_W-1-:MEM_DATA_W];
  assign m_wstrb = wdat_head[PART_W+1+POISON_W+:HALF_BYTES];
  assign m_wuser = wdat_head[PART_W+1+:POISON_W];
  assign m_wlast = wdat_head[PART_W];
  assign m_bready = port_open;

  // Statistics
  assign st_rbeat_valid = st_rbeat_valid_q;
  assign st_rbeat_part = st_rbeat_part_q;
  assign st_wbeat_valid = st_wbeat_valid_q;
  assign st_wbeat_part = st_wbeat_part_q;

endmodule
