// Commit-stream monitor, bound into the tag pipeline
module dsy_cs_monitor (
    input logic clk,
    input logic cs_valid,
    input logic [3:0] cs_opc,
    input logic [2:0] cs_outcome,
    input logic [3:0] cs_src,
    input logic [6:0] cs_rid,
    input logic [2:0] cs_part,
    input logic [40:0] cs_line,
    input logic cs_half,
    input logic [63:0] cs_mask,
    input logic [511:0] cs_data,
    input logic cs_hwr,
    input logic [7:0] cs_hseq,
    input logic cs_sb_valid,
    input logic [3:0] cs_sb_reason,
    input logic [3:0] cs_aop,
    input logic [2:0] cs_atype,
    input logic [63:0] cs_cmp
);
  import dsy_tb_pkg::*;

  always @(posedge clk) begin
    if (!in_reset) begin
      cs_rec_t rec;

      if ($isunknown(cs_valid) || $isunknown(cs_sb_valid))
        sb_fail("commit stream valid is unknown");
      if (cs_valid && cs_sb_valid) sb_fail("commit and send-back in one cycle");

      // Idle records must be all zero
      if (!cs_valid && !cs_sb_valid &&
          ({cs_opc, cs_outcome, cs_src, cs_rid, cs_part, cs_line, cs_half, cs_mask, cs_hwr,
            cs_hseq, cs_sb_reason, cs_aop, cs_atype, cs_cmp} != 0 || cs_data != 0))
        sb_fail("commit stream fields not zero while idle");

      if (cs_valid || cs_sb_valid) begin
        if ($isunknown({cs_opc, cs_outcome, cs_src, cs_line, cs_half, cs_mask, cs_hwr, cs_hseq}))
          sb_fail("commit record carries unknown bits");
        rec.cyc = cycle;
        rec.valid = cs_valid;
        rec.opc = cs_opc;
        rec.outcome = cs_outcome;
        rec.src = cs_src;
        rec.rid = cs_rid;
        rec.part = cs_part;
        rec.line = cs_line;
        rec.half = cs_half;
        rec.mask = cs_mask;
        rec.data = cs_data;
        rec.hwr = cs_hwr;
        rec.hseq = cs_hseq;
        rec.sb_valid = cs_sb_valid;
        rec.sb_reason = cs_sb_reason;
        rec.aop = cs_aop;
        rec.atype = cs_atype;
        rec.cmp = cs_cmp;
        if ((cs_sb_valid || cs_outcome != CS_ATOMIC) && {cs_aop, cs_atype, cs_cmp} != 0)
          sb_fail("atomic fields set on a record that is not an ATOMIC commit");
        if ($isunknown({cs_aop, cs_atype, cs_cmp})) sb_fail("atomic fields carry unknown bits");
        cs_q.push_back(rec);
      end
    end
  end

endmodule

bind dsy_tag_pipe dsy_cs_monitor u_cs_monitor (
    .clk(clk),
    .cs_valid(cs_valid),
    .cs_opc(cs_opc),
    .cs_outcome(cs_outcome),
    .cs_src(cs_src),
    .cs_rid(cs_rid),
    .cs_part(cs_part),
    .cs_line(cs_line),
    .cs_half(cs_half),
    .cs_mask(cs_mask),
    .cs_data(cs_data),
    .cs_hwr(cs_hwr),
    .cs_hseq(cs_hseq),
    .cs_sb_valid(cs_sb_valid),
    .cs_sb_reason(cs_sb_reason),
    .cs_aop(cs_aop),
    .cs_atype(cs_atype),
    .cs_cmp(cs_cmp)
);
