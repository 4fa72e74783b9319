// AXI write path. Each AW takes an entry of the burst table, in arrival order,
// and its W beats are gathered into 64-byte chunks in the same order. A chunk
// with any strobe set goes to a small chunk queue for the holding register and
// counts as outstanding in its burst entry until its commit acknowledgement
// arrives. B is sent from the oldest entry once all its beats are cut and
// nothing is outstanding.
module dsy_axi_wr (
    clk,
    rst_n,
    intake_ok,
    part_live,
    s_awvalid,
    s_awready,
    s_awid,
    s_awaddr,
    s_awlen,
    s_awsize,
    s_awburst,
    s_awuser,
    s_wvalid,
    s_wready,
    s_wdata,
    s_wstrb,
    s_wlast,
    s_bvalid,
    s_bready,
    s_bid,
    s_bresp,
    wc_valid,
    wc_take,
    wc_line,
    wc_half,
    wc_mask,
    wc_data,
    wc_part,
    wc_scope,
    wc_burst,
    ack_valid,
    ack_burst,
    ack_err,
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

  // Burst table and queues
  localparam BT_ENTRIES = 16;
  localparam BT_W = 4;
  localparam BT_CNT_W = 7;
  localparam AWQ_DEPTH = 4;
  localparam CHQ_DEPTH = 2;
  localparam SADDR_W = ADDR_W - 5;
  localparam AWQ_W = 1 + SADDR_W + 8 + PART_W + 1;
  localparam CHQ_W = BT_W + 1 + PART_W + LINE_W + 1 + 64 + HALF_W;

  input clk;
  input rst_n;
  input intake_ok;
  input [MAX_PARTS-1:0] part_live;

  // AXI write address
  input s_awvalid;
  output s_awready;
  input [AXI_ID_W-1:0] s_awid;
  input [ADDR_W-1:0] s_awaddr;
  input [8-1:0] s_awlen;
  input [3-1:0] s_awsize;
  input [2-1:0] s_awburst;
  input [AXI_USER_W-1:0] s_awuser;

  // AXI write data; beats are counted from AWLEN
  input s_wvalid;
  output s_wready;
  input [BEAT_W-1:0] s_wdata;
  input [BEAT_BYTES-1:0] s_wstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  input s_wlast;
  /* verilator lint_on UNUSEDSIGNAL */

  // AXI write response
  output s_bvalid;
  input s_bready;
  output [AXI_ID_W-1:0] s_bid;
  output [2-1:0] s_bresp;

  // Write chunks for the holding register
  output wc_valid;
  input wc_take;
  output [LINE_W-1:0] wc_line;
  output wc_half;
  output [63:0] wc_mask;
  output [HALF_W-1:0] wc_data;
  output [PART_W-1:0] wc_part;
  output wc_scope;
  output [BT_W-1:0] wc_burst;

  // Commit acknowledgements
  input ack_valid;
  input [BT_W-1:0] ack_burst;
  input ack_err;

  // Unsupported burst accepted
  output bad_valid;
  output [ADDR_W-1:0] bad_addr;

  integer i;

  // Burst table
  reg [AXI_ID_W-1:0] bt_id_q[0:BT_ENTRIES-1];
  reg [BT_ENTRIES-1:0] bt_err_q;
  reg [BT_ENTRIES-1:0] bt_cut_q;
  reg [BT_CNT_W-1:0] bt_cnt_q[0:BT_ENTRIES-1];
  reg [BT_W-1:0] bt_head_q;
  reg [BT_W-1:0] bt_tail_q;
  reg [BT_W:0] bt_used_q;

  // Cutter
  reg w_active_q;
  reg [SADDR_W-1:0] w_addr_q;
  reg [8:0] w_left_q;
  reg [PART_W-1:0] w_part_q;
  reg w_scope_q;
  reg w_err_q;
  reg [BT_W-1:0] w_burst_q;
  reg [HALF_W-1:0] g_data_q;
  reg [63:0] g_mask_q;

  // B channel
  reg b_valid_q;
  reg [AXI_ID_W-1:0] b_id_q;
  reg b_err_q;

  // Beat position and chunk ends
  wire awq_empty;
  wire chq_full;
  wire chq_empty;
  wire [CHQ_W-1:0] chq_head;
  wire wready = w_active_q && (w_err_q || !chq_full);
  wire w_fire = s_wvalid && wready;
  wire sector = w_addr_q[0];
  wire beat_last = (w_left_q == 9'd1);
  wire chunk_end = sector || beat_last;
  wire [63:0] beat_mask = sector ? {s_wstrb, 32'd0} : {32'd0, s_wstrb};
  wire [63:0] chunk_mask = g_mask_q | beat_mask;
  wire [HALF_W-1:0] chunk_data = sector ? {s_wdata, g_data_q[BEAT_W-1:0]} :
      {g_data_q[HALF_W-1:BEAT_W], s_wdata};
  wire chunk_push = w_fire && chunk_end && !w_err_q && (chunk_mask != 64'd0);
  wire burst_done = w_fire && beat_last;
  wire aw_pop = (!w_active_q || burst_done) && !awq_empty;

  // Write address intake
  wire aw_ok;
  wire awq_full;
  wire [AWQ_W-1:0] awq_head;
  wire bt_full = (bt_used_q == BT_ENTRIES[BT_W:0]);
  wire awready = intake_ok && !awq_full && !bt_full;
  wire aw_fire = s_awvalid && awready;

  dsy_axi_burst_check #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_aw_check (
      .addr(s_awaddr[11:0]),
      .len(s_awlen),
      .size(s_awsize),
      .burst(s_awburst),
      .part(s_awuser[PART_W-1:0]),
      .part_live(part_live),
      .ok(aw_ok)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(AWQ_DEPTH+1)-1:0] awq_count;
  wire [$clog2(CHQ_DEPTH+1)-1:0] chq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dsy_fifo #(
      .DEPTH(AWQ_DEPTH),
      .WIDTH(AWQ_W)
  ) u_aw_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(aw_fire),
      .push_data({!aw_ok, s_awaddr[ADDR_W-1:5], s_awlen, s_awuser[PART_W-1:0], s_awuser[PART_W]}),
      .pop(aw_pop),
      .pop_data(awq_head),
      .empty(awq_empty),
      .full(awq_full),
      .count(awq_count)
  );

  // W beats into chunks

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_active_q <= 1'b0;
      w_addr_q <= {SADDR_W{1'b0}};
      w_left_q <= 9'd0;
      w_part_q <= {PART_W{1'b0}};
      w_scope_q <= 1'b0;
      w_err_q <= 1'b0;
      w_burst_q <= {BT_W{1'b0}};
      g_mask_q <= 64'd0;
    end else begin
      if (aw_pop) begin
        w_active_q <= 1'b1;
        {w_err_q, w_addr_q} <= awq_head[AWQ_W-1:8+PART_W+1];
        w_left_q <= {1'b0, awq_head[PART_W+1+:8]} + 9'd1;
        w_part_q <= awq_head[1+:PART_W];
        w_scope_q <= awq_head[0];
      end else if (w_fire) begin
        w_active_q <= !beat_last;
        w_addr_q   <= w_addr_q + 1'b1;
        w_left_q   <= w_left_q - 9'd1;
      end
      if (burst_done) begin
        w_burst_q <= w_burst_q + 1'b1;
      end
      if (w_fire) begin
        g_mask_q <= chunk_end ? 64'd0 : chunk_mask;
      end
    end
  end

  always @(posedge clk) begin
    if (w_fire && !chunk_end) begin
      g_data_q <= chunk_data;
    end
  end

  dsy_fifo #(
      .DEPTH(CHQ_DEPTH),
      .WIDTH(CHQ_W)
  ) u_chunk_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(chunk_push),
      .push_data({
        w_burst_q, w_scope_q, w_part_q, w_addr_q[SADDR_W-1:2], w_addr_q[1], chunk_mask, chunk_data
      }),
      .pop(wc_take),
      .pop_data(chq_head),
      .empty(chq_empty),
      .full(chq_full),
      .count(chq_count)
  );

  // Burst table: outstanding chunks per burst, counted from the chunk queue push
  wire b_ready_head = (bt_used_q != {(BT_W + 1) {1'b0}}) && bt_cut_q[bt_head_q] &&
      (bt_cnt_q[bt_head_q] == {BT_CNT_W{1'b0}});
  wire b_load = b_ready_head && (!b_valid_q || s_bready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bt_err_q  <= {BT_ENTRIES{1'b0}};
      bt_cut_q  <= {BT_ENTRIES{1'b0}};
      bt_head_q <= {BT_W{1'b0}};
      bt_tail_q <= {BT_W{1'b0}};
      bt_used_q <= {(BT_W + 1) {1'b0}};
      for (i = 0; i < BT_ENTRIES; i = i + 1) begin
        bt_cnt_q[i] <= {BT_CNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < BT_ENTRIES; i = i + 1) begin
        bt_cnt_q[i] <= bt_cnt_q[i] +
            {{(BT_CNT_W - 1) {1'b0}}, chunk_push && (w_burst_q == i[BT_W-1:0])} -
            {{(BT_CNT_W - 1) {1'b0}}, ack_valid && (ack_burst == i[BT_W-1:0])};
      end
      if (aw_fire) begin
        bt_err_q[bt_tail_q] <= !aw_ok;
        bt_cut_q[bt_tail_q] <= 1'b0;
        bt_tail_q <= bt_tail_q + 1'b1;
      end
      if (ack_valid && ack_err) begin
        bt_err_q[ack_burst] <= 1'b1;
      end
      if (burst_done) begin
        bt_cut_q[w_burst_q] <= 1'b1;
      end
      if (b_load) begin
        bt_head_q <= bt_head_q + 1'b1;
      end
      bt_used_q <= bt_used_q + {{BT_W{1'b0}}, aw_fire} - {{BT_W{1'b0}}, b_load};
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      bt_id_q[bt_tail_q] <= s_awid;
    end
  end

  // B channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_id_q <= {AXI_ID_W{1'b0}};
      b_err_q <= 1'b0;
    end else if (b_load) begin
      b_valid_q <= 1'b1;
      b_id_q <= bt_id_q[bt_head_q];
      b_err_q <= bt_err_q[bt_head_q];
    end else if (s_bready) begin
      b_valid_q <= 1'b0;
    end
  end

  // Outputs
  assign s_awready = awready;
  assign s_wready = wready;
  assign s_bvalid = b_valid_q;
  assign s_bid = b_id_q;
  assign s_bresp = b_err_q ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign wc_valid = !chq_empty;
  assign {wc_burst, wc_scope, wc_part, wc_line, wc_half, wc_mask, wc_data} = chq_head;
  assign bad_valid = aw_fire && !aw_ok;
  assign bad_addr = s_awaddr;

endmodule
