// M11 miter harness: the tree's MSHR file and the mutated one on the same inputs
module dsy_mshr_m11_fv (
    clk,
    cfg_ms_quota,
    lk_valid,
    lk_line,
    ma_valid,
    ma_new,
    ma_idx,
    ma_line,
    ma_way,
    ma_part,
    ma_pend,
    ma_fetch,
    ma_keep,
    ma_rd_valid,
    ma_rd_src,
    ma_rd_rid,
    ma_rd_half,
    rd_ready,
    mr_valid,
    mr_id,
    mr_data,
    mr_poison,
    mr_err,
    mop_ready,
    mrs_valid,
    mrs_tag,
    mrs_half,
    mrs_data,
    mrs_poison,
    rsp_credit,
    iss_rsv,
    aux_ready,
    cmt_valid,
    cmt_cls,
    cmt_src,
    cmt_rid,
    cmt_done
);

  localparam CAPACITY_KIB = 1024;
  localparam NUM_WAYS = 16;
  localparam NUM_PORTS = 8;
  localparam NUM_MSHRS = 32;
  localparam NUM_PARTS = 8;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  input clk;
  input [MAX_PARTS*QUOTA_W-1:0] cfg_ms_quota;
  input lk_valid;
  input [LINE_W-1:0] lk_line;
  input ma_valid;
  input ma_new;
  input [MSHR_W-1:0] ma_idx;
  input [LINE_W-1:0] ma_line;
  input [WAY_W-1:0] ma_way;
  input [PART_W-1:0] ma_part;
  input [4-1:0] ma_pend;
  input [2-1:0] ma_fetch;
  input [128-1:0] ma_keep;
  input ma_rd_valid;
  input [SRC_W-1:0] ma_rd_src;
  input [RID_W-1:0] ma_rd_rid;
  input ma_rd_half;
  input rd_ready;
  input mr_valid;
  input [MEM_ID_W-1:0] mr_id;
  input [MEM_DATA_W-1:0] mr_data;
  input [POISON_W-1:0] mr_poison;
  input mr_err;
  input mop_ready;
  input mrs_valid;
  input [MSHR_W-1:0] mrs_tag;
  input mrs_half;
  input [HALF_W-1:0] mrs_data;
  input [POISON_W-1:0] mrs_poison;
  input [NUM_SRCS*RSP_CREDIT_W-1:0] rsp_credit;
  input [NUM_SRCS-1:0] iss_rsv;
  input aux_ready;
  input cmt_valid;
  input [CLS_W-1:0] cmt_cls;
  input [SRC_W-1:0] cmt_src;
  input [RID_W-1:0] cmt_rid;
  input cmt_done;

  // Reset in the first cycle only
  reg init_q = 1'b0;
  always @(posedge clk) init_q <= 1'b1;
  wire rst_n = init_q;

  wire trigger;

  // Both copies power up in the same state, which need not be a reset state
  always @* begin
    if (!init_q) begin
      assume (!trigger);
    end
  end

  // The commit stage stores reads of the client ports, the copy engine, host I/O and
  // host requests only. cmt_src stays free, because it also carries internal sources
  // (SRC_REPAIR) that the MSHR file only compares.
  always @* begin
    if (ma_valid && ma_rd_valid) begin
      assume (ma_rd_src < NUM_SRCS);
    end
  end

  // Outputs and registers agree in every cycle
  always @* begin
    assert (!trigger);
  end

  dsy_mshr_m11_miter u_miter (
      .in_clk(clk),
      .in_rst_n(rst_n),
      .in_cfg_ms_quota(cfg_ms_quota),
      .in_lk_valid(lk_valid),
      .in_lk_line(lk_line),
      .in_ma_valid(ma_valid),
      .in_ma_new(ma_new),
      .in_ma_idx(ma_idx),
      .in_ma_line(ma_line),
      .in_ma_way(ma_way),
      .in_ma_part(ma_part),
      .in_ma_pend(ma_pend),
      .in_ma_fetch(ma_fetch),
      .in_ma_keep(ma_keep),
      .in_ma_rd_valid(ma_rd_valid),
      .in_ma_rd_src(ma_rd_src),
      .in_ma_rd_rid(ma_rd_rid),
      .in_ma_rd_half(ma_rd_half),
      .in_rd_ready(rd_ready),
      .in_mr_valid(mr_valid),
      .in_mr_id(mr_id),
      .in_mr_data(mr_data),
      .in_mr_poison(mr_poison),
      .in_mr_err(mr_err),
      .in_mop_ready(mop_ready),
      .in_mrs_valid(mrs_valid),
      .in_mrs_tag(mrs_tag),
      .in_mrs_half(mrs_half),
      .in_mrs_data(mrs_data),
      .in_mrs_poison(mrs_poison),
      .in_rsp_credit(rsp_credit),
      .in_iss_rsv(iss_rsv),
      .in_aux_ready(aux_ready),
      .in_cmt_valid(cmt_valid),
      .in_cmt_cls(cmt_cls),
      .in_cmt_src(cmt_src),
      .in_cmt_rid(cmt_rid),
      .in_cmt_done(cmt_done),
      .trigger(trigger)
  );

endmodule
