// Maintenance steps in the tag pipeline, bound into dsy_tag_pipe
module dsy_maint_pipe_sva #(
    parameter int NUM_WAYS = 16,
    parameter int WAY_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic valid_s3,
    input logic mnt_set_s3,
    input logic mnt_act_s3,
    input logic [WAY_W-1:0] mnt_way_s3,
    input logic [NUM_WAYS-1:0] twr_eff_s3,
    input logic [NUM_WAYS-1:0] way_lock_s3,
    input logic [NUM_WAYS-1:0] mnt_work_s3,
    input logic mnt_more_s3,
    input logic cmt_valid,
    input logic cmt_done,
    input logic [1:0] cmt_cls,
    input logic mnt_more,
    input logic mnt_wb,
    input logic mnt_drop,
    input logic wa_valid,
    input logic dop_valid,
    input logic [1:0] dop_kind
);

  localparam logic [1:0] CLS_MAINT = 2'd2;

  // A set step acts only on a way whose entry no older operation may rewrite
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s3 && mnt_set_s3 && mnt_act_s3 |->
      mnt_work_s3[mnt_way_s3] && !twr_eff_s3[mnt_way_s3] && !way_lock_s3[mnt_way_s3])
  else $error("maint: set step acts on a way it cannot trust");
  assert property (@(posedge clk) disable iff (!rst_n) valid_s3 && mnt_more_s3 |-> mnt_set_s3)
  else $error("maint: repeat asked by a line step");

  // Step results only from committing maintenance operations
  assert property (@(posedge clk) disable iff (!rst_n)
      (mnt_wb || mnt_drop) |-> cmt_valid && cmt_done && cmt_cls == CLS_MAINT)
  else $error("maint: step result without a maintenance commit");
  assert property (@(posedge clk) disable iff (!rst_n) mnt_more |-> cmt_valid && cmt_cls == CLS_MAINT)
  else $error("maint: repeat flag outside a maintenance record");

  // A step that writes back allocates an entry and sends only victim reads
  assert property (@(posedge clk) disable iff (!rst_n)
      mnt_wb |-> wa_valid && dop_valid && dop_kind == 2'd0)
  else $error("maint: write-back without its entry and victim reads");
  assert property (@(posedge clk) disable iff (!rst_n)
      cmt_valid && cmt_cls == CLS_MAINT && !mnt_wb |-> !wa_valid && !dop_valid)
  else $error("maint: data-array work for a step that writes nothing back");

endmodule

bind dsy_tag_pipe dsy_maint_pipe_sva #(
    .NUM_WAYS(NUM_WAYS),
    .WAY_W(WAY_W)
) u_maint_sva (
    .clk(clk),
    .rst_n(rst_n),
    .valid_s3(tp_valid_s3),
    .mnt_set_s3(tp_mnt_set_s3),
    .mnt_act_s3(tp_mnt_act_s3),
    .mnt_way_s3(tp_mnt_way_s3),
    .twr_eff_s3(tp_twr_eff_s3),
    .way_lock_s3(tp_way_lock_s3),
    .mnt_work_s3(tp_mnt_work_s3),
    .mnt_more_s3(tp_mnt_more_s3),
    .cmt_valid(cmt_valid),
    .cmt_done(cmt_done),
    .cmt_cls(cmt_cls),
    .mnt_more(mnt_more),
    .mnt_wb(mnt_wb),
    .mnt_drop(mnt_drop),
    .wa_valid(wa_valid),
    .dop_valid(dop_valid),
    .dop_kind(dop_kind)
);
