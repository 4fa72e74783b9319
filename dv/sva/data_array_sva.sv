// Checkers bound into the data array and its bank, fill table and response join

module dsy_data_array_sva #(
    parameter int SET_W = 9,
    parameter int WAY_W = 4,
    parameter int MSHR_W = 7,
    parameter int LINE_W = 41
) (
    input logic clk,
    input logic rst_n,
    input logic live_q,
    input logic [7:0] da_bank_ready,
    input logic dop_valid,
    input logic [1:0] dop_kind,
    input logic [SET_W-1:0] dop_set,
    input logic [WAY_W-1:0] dop_way,
    input logic dop_half,
    input logic [63:0] dop_mask,
    input logic dop_vic_valid,
    input logic [3:0] dop_vic_sectors,
    input logic rsp_slot_free,
    input logic mop_valid,
    input logic mop_ready,
    input logic mop_kind,
    input logic [MSHR_W-1:0] mop_tag,
    input logic [SET_W-1:0] mop_set,
    input logic [WAY_W-1:0] mop_way,
    input logic [LINE_W-1:0] mop_line,
    input logic mop_half,
    input logic [511:0] mop_data,
    input logic [7:0] mop_poison,
    input logic [63:0] mop_keep,
    input logic da_rsp_valid,
    input logic vd_valid,
    input logic mrs_valid,
    input logic err_valid
);

  localparam logic [1:0] KIND_READ = 2'd1;
  localparam logic [1:0] KIND_WRITE = 2'd2;
  localparam logic [1:0] KIND_ATOMIC = 2'd3;

  // Banks this commit uses
  logic [3:0] own_sectors;
  logic [3:0] sectors;
  logic [7:0] banks;

  always_comb begin
    own_sectors = 4'b0000;
    if (dop_kind == KIND_READ || dop_kind == KIND_WRITE || dop_kind == KIND_ATOMIC) begin
      own_sectors[{dop_half, 1'b0}] = |dop_mask[31:0];
      own_sectors[{dop_half, 1'b1}] = |dop_mask[63:32];
    end
    sectors = own_sectors | (dop_vic_valid ? dop_vic_sectors : 4'b0000);
    banks = 8'h00;
    for (int s = 0; s < 4; s++) banks[2*s+(dop_way[0]^dop_set[0])] = sectors[s];
  end

  // Commit-stage contract
  assert property (@(posedge clk) disable iff (!rst_n) dop_valid |-> ((banks & ~da_bank_ready) == 8'h00))
  else $fatal(1, "data array: commit uses a bank that was not ready");
  assert property (@(posedge clk) disable iff (!rst_n)
      dop_valid && (dop_kind == KIND_READ || dop_kind == KIND_ATOMIC) |->
          (dop_mask != 64'h0) && rsp_slot_free)
  else $fatal(1, "data array: read or atomic with an empty mask or without a response slot");

  // An atomic names one aligned operand of 2, 4 or 8 bytes
  function automatic bit operand_mask(logic [63:0] m);
    int n = $countones(m);
    int lo = 0;
    for (int i = 63; i >= 0; i--) if (m[i]) lo = i;
    return (n inside {2, 4, 8}) && (lo % n == 0) && (m == (((64'h1 << n) - 1) << lo));
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n)
      dop_valid && (dop_kind == KIND_ATOMIC) |-> operand_mask(dop_mask))
  else $fatal(1, "data array: atomic mask %h is not one operand in one word", dop_mask);

  // MSHR handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      mop_valid && !mop_ready |=> mop_valid && $stable({mop_kind, mop_tag, mop_set, mop_way, mop_line,
                                                       mop_half, mop_data, mop_poison, mop_keep}))
  else $fatal(1, "data array: MSHR operation dropped or changed while waiting");

  // Nothing is taken before the array is live
  assert property (@(posedge clk) disable iff (!rst_n) !live_q |-> (da_bank_ready == 8'h00) && !mop_ready)
  else $fatal(1, "data array: ready in its first cycle out of reset");
  assert property (@(posedge clk) disable iff (!rst_n)
      !live_q |-> !da_rsp_valid && !vd_valid && !mrs_valid && !err_valid)
  else $fatal(1, "data array: output in its first cycle out of reset");

endmodule

module dsy_data_bank_sva #(
    parameter int ROW_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [ROW_W-1:0] in_row,
    input logic bank_ready,
    input logic vic_push,
    input logic vic_pop,
    input logic vic_full,
    input logic vic_empty,
    input logic [2:0] vic_count,
    input logic [2:0] vic_rsv_q,
    input logic issue,
    input logic sel_wdirect,
    input logic [ROW_W-1:0] sel_row,
    input logic op_valid_s1,
    input logic op_rmw_s1,
    input logic [ROW_W-1:0] op_row_s1,
    input logic op_valid_s2,
    input logic op_rmw_s2,
    input logic [ROW_W-1:0] op_row_s2,
    input logic wr_valid_w,
    input logic at_in_valid,
    input logic at_valid_a1,
    input logic at_valid_a2,
    input logic at_valid_a3,
    input logic at_valid_w,
    input logic [ROW_W-1:0] at_row_a1,
    input logic [ROW_W-1:0] at_row_a2,
    input logic [ROW_W-1:0] at_row_a3,
    input logic op_at_s1,
    input logic op_at_s2,
    input logic sel_rmw,
    input logic sel_read,
    input logic mop_take,
    input logic mop_cand_valid,
    input logic [ROW_W-1:0] mop_cand_row,
    input logic scrub_take,
    input logic scrub_valid_q
);

  // Queue and victim buffer
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> bank_ready)
  else $fatal(1, "bank: entry for a bank that was not ready");
  assert property (@(posedge clk) disable iff (!rst_n) vic_push |-> !vic_full)
  else $fatal(1, "bank: victim buffer overflow");
  assert property (@(posedge clk) disable iff (!rst_n) vic_pop |-> !vic_empty)
  else $fatal(1, "bank: victim buffer underflow");
  assert property (@(posedge clk) disable iff (!rst_n) vic_count <= vic_rsv_q)
  else $fatal(1, "bank: victim sector without a reservation");

  // RAM port and write ordering
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !wr_valid_w)
  else $fatal(1, "bank: issue in the cycle of a read-modify-write's write");
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && sel_wdirect |-> !(op_valid_s1 && op_rmw_s1 && op_row_s1 == sel_row) &&
                               !(op_valid_s2 && op_rmw_s2 && op_row_s2 == sel_row))
  else $fatal(1, "bank: plain write overtook a read-modify-write of its row");
  // Atomic write: one port write a cycle, and the ALU result lines up with its stages
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_valid_w && at_valid_w))
  else $fatal(1, "bank: read-modify-write and atomic write in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !at_valid_w)
  else $fatal(1, "bank: issue in the cycle of an atomic's write");
  assert property (@(posedge clk) disable iff (!rst_n) at_valid_w == $past(at_valid_a3))
  else $fatal(1, "bank: atomic ALU result out of step with its row");
  assert property (@(posedge clk) disable iff (!rst_n) at_valid_a1 == $past(at_in_valid))
  else $fatal(1, "bank: atomic stage lost");

  // Forwarding of an atomic's word needs a reader's correct stage no earlier than the
  // write, and a plain write of the row goes after it
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && sel_read |-> !(op_valid_s1 && op_at_s1 && op_row_s1 == sel_row) &&
                            !(op_valid_s2 && op_at_s2 && op_row_s2 == sel_row) &&
                            !(at_valid_a1 && at_row_a1 == sel_row))
  else $fatal(1, "bank: read of a row whose atomic result cannot be forwarded yet");
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && sel_wdirect |-> !(op_valid_s1 && op_at_s1 && op_row_s1 == sel_row) &&
                               !(op_valid_s2 && op_at_s2 && op_row_s2 == sel_row) &&
                               !(at_valid_a1 && at_row_a1 == sel_row) &&
                               !(at_valid_a2 && at_row_a2 == sel_row) &&
                               !(at_valid_a3 && at_row_a3 == sel_row))
  else $fatal(1, "bank: plain write overtook an atomic of its row");
  assert property (@(posedge clk) disable iff (!rst_n) issue && sel_rmw |-> !at_valid_a1)
  else $fatal(1, "bank: read-modify-write would write in an atomic's write cycle");

  assert property (@(posedge clk) disable iff (!rst_n) mop_take |-> mop_cand_valid)
  else $fatal(1, "bank: took MSHR work that was not offered");

  // Both sectors of a fetched half stay pending until the MSHR has its answers, so a
  // sector with MSHR work waiting sees no commit-stage access
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && mop_cand_valid |-> (in_row != mop_cand_row))
  else $fatal(1, "bank: commit-stage access to a sector whose MSHR work is still waiting");
  assert property (@(posedge clk) disable iff (!rst_n) scrub_take |-> scrub_valid_q)
  else $fatal(1, "bank: scrub issued from an empty slot");

endmodule

module dsy_data_bank_scrub_sva (
    input logic clk,
    input logic rst_n,
    input logic scrub_push,
    input logic [3:0] scrub_slot
);

  assert property (@(posedge clk) disable iff (!rst_n) scrub_push |-> scrub_slot < 4)
  else $fatal(1, "bank: scrub queue overflow");

endmodule

module dsy_data_bank_event_sva (
    input logic clk,
    input logic rst_n,
    input logic op_valid_s2,
    input logic op_scrub_s2,
    input logic [3:0] single_s2,
    input logic [3:0] uncorr_s2,
    input logic ev_valid,
    input logic ev_uncorr
);

  // Every access that finds an error reports it, except a scrub's corrected words, which
  // the read that queued the scrub reported
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid_s2 && (uncorr_s2 != 4'h0) |=> ev_valid && ev_uncorr)
  else $fatal(1, "bank: uncorrectable word found without an event");
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid_s2 && !op_scrub_s2 && (single_s2 != 4'h0) |=> ev_valid)
  else $fatal(1, "bank: corrected word found without an event");
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid_s2 && op_scrub_s2 && (uncorr_s2 == 4'h0) |=> !ev_valid)
  else $fatal(1, "bank: scrub reported a corrected word again");
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid |-> $past(op_valid_s2))
  else $fatal(1, "bank: ECC event without an access");

endmodule

module dsy_data_bank_queue_sva (
    input logic clk,
    input logic rst_n,
    input logic fifo_push,
    input logic fifo_pop,
    input logic fifo_full,
    input logic fifo_empty,
    input logic vic_done_q,
    input logic head_valid,
    input logic issue,
    input logic in_valid,
    input logic in_wr,
    input logic in_vic,
    input logic [3:0] in_poison,
    input logic [3:0] in_vic_poison
);

  // Poison comes only with a write, and poison for a grant only with a victim read
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && (in_poison != 4'h0) |-> in_wr)
  else $fatal(1, "bank queue: poison on an entry that writes nothing");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && (in_vic_poison != 4'h0) |-> in_vic)
  else $fatal(1, "bank queue: grant poison on an entry without a victim read");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full)
  else $fatal(1, "bank queue: overflow");
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> !fifo_empty)
  else $fatal(1, "bank queue: underflow");
  assert property (@(posedge clk) disable iff (!rst_n) vic_done_q |-> !fifo_empty)
  else $fatal(1, "bank queue: victim step recorded for an empty queue");
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> head_valid)
  else $fatal(1, "bank queue: issue without a head");

  // Progress: the head leaves within a bounded time
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_empty |-> ##[0:12] fifo_pop)
  else $fatal(1, "bank queue: head stuck");

endmodule

module dsy_data_mop_sva #(
    parameter int SLOTS = 6,
    parameter int MOP_W = 3,
    parameter int FILL_WAIT = 16
) (
    input logic clk,
    input logic rst_n,
    input logic accept,
    input logic pop,
    input logic [3:0] count_q,
    input logic [SLOTS-1:0] ent_valid_q,
    input logic [2*SLOTS-1:0] ent_issued_q,
    input logic [2*SLOTS-1:0] ent_done_q,
    input logic [MOP_W-1:0] head_q,
    input logic head_issued,
    input logic [7:0] take,
    input logic [7:0] cand_valid,
    input logic [8*MOP_W-1:0] cand_idx,
    input logic [7:0] wr_valid,
    input logic [8*MOP_W-1:0] wr_idx,
    input logic [7:0] block
);

  assert property (@(posedge clk) disable iff (!rst_n) accept |-> (count_q < SLOTS))
  else $fatal(1, "fill table: overflow");
  assert property (@(posedge clk) disable iff (!rst_n) $countones(ent_valid_q) == count_q)
  else $fatal(1, "fill table: count does not match the entries");

  for (genvar b = 0; b < 8; b++) begin : gen_bank
    assert property (@(posedge clk) disable iff (!rst_n)
        take[b] |-> cand_valid[b] && ent_valid_q[cand_idx[MOP_W*b+:MOP_W]] &&
                    !ent_issued_q[2*cand_idx[MOP_W*b+:MOP_W]+((b >> 1) & 1)])
    else $fatal(1, "fill table: bank %0d took a sector that is not waiting", b);
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[b] |-> ent_valid_q[wr_idx[MOP_W*b+:MOP_W]] &&
                        ent_issued_q[2*wr_idx[MOP_W*b+:MOP_W]+((b >> 1) & 1)] &&
                        !ent_done_q[2*wr_idx[MOP_W*b+:MOP_W]+((b >> 1) & 1)])
    else $fatal(1, "fill table: bank %0d returned a sector twice or unasked", b);
  end

  // A waiting head is issued within its wait limit plus the drain of its banks
  assert property (@(posedge clk) disable iff (!rst_n)
      ent_valid_q[head_q] && !head_issued |-> ##[0:FILL_WAIT+32] head_issued)
  else $fatal(1, "fill table: head starved");

  // Head wait, counted while the head entry is valid and not fully issued
  int unsigned head_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_wait <= 0;
    else if (pop || !ent_valid_q[head_q] || head_issued) head_wait <= 0;
    else if (head_wait < FILL_WAIT) head_wait <= head_wait + 1;
  end

  // Banks are closed to the commit stage only for a head that has waited FILL_WAIT cycles
  assert property (@(posedge clk) disable iff (!rst_n) (block != 8'h00) |-> head_wait >= FILL_WAIT)
  else $fatal(1, "fill table: banks closed for a head that waited %0d cycles", head_wait);

endmodule

module dsy_data_rsp_join_sva #(
    parameter int SLOTS = 8,
    parameter int SLOT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic alloc_valid,
    input logic [SLOT_W-1:0] alloc_idx,
    input logic slot_free,
    input logic [SLOTS-1:0] valid_q,
    input logic [2*SLOTS-1:0] need_q,
    input logic [2*SLOTS-1:0] got_q,
    input logic [7:0] wr_valid,
    input logic [8*SLOT_W-1:0] wr_slot,
    input logic out_valid_q,
    input logic [SLOT_W-1:0] out_slot_q
);

  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> slot_free && !valid_q[alloc_idx])
  else $fatal(1, "response join: allocation without a free slot");
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_q |-> valid_q[out_slot_q] &&
                      ((got_q[2*out_slot_q+:2] | ~need_q[2*out_slot_q+:2]) == 2'b11))
  else $fatal(1, "response join: response before both sectors");

  for (genvar b = 0; b < 8; b++) begin : gen_bank
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[b] |-> valid_q[wr_slot[SLOT_W*b+:SLOT_W]] &&
                        need_q[2*wr_slot[SLOT_W*b+:SLOT_W]+((b >> 1) & 1)] &&
                        !got_q[2*wr_slot[SLOT_W*b+:SLOT_W]+((b >> 1) & 1)])
    else $fatal(1, "response join: bank %0d wrote a sector twice or unasked", b);
  end

  // Every read is answered within a bounded time
  for (genvar s = 0; s < SLOTS; s++) begin : gen_slot
    assert property (@(posedge clk) disable iff (!rst_n) valid_q[s] |-> ##[0:64] !valid_q[s])
    else $fatal(1, "response join: slot %0d held too long", s);
  end

endmodule

bind dsy_data_array dsy_data_array_sva #(
    .SET_W (SET_W),
    .WAY_W (WAY_W),
    .MSHR_W(MSHR_W),
    .LINE_W(LINE_W)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .live_q(live_q),
    .da_bank_ready(da_bank_ready),
    .dop_valid(dop_valid),
    .dop_kind(dop_kind),
    .dop_set(dop_set),
    .dop_way(dop_way),
    .dop_half(dop_half),
    .dop_mask(dop_mask),
    .dop_vic_valid(dop_vic_valid),
    .dop_vic_sectors(dop_vic_sectors),
    .rsp_slot_free(rsp_slot_free),
    .mop_valid(mop_valid),
    .mop_ready(mop_ready),
    .mop_kind(mop_kind),
    .mop_tag(mop_tag),
    .mop_set(mop_set),
    .mop_way(mop_way),
    .mop_line(mop_line),
    .mop_half(mop_half),
    .mop_data(mop_data),
    .mop_poison(mop_poison),
    .mop_keep(mop_keep),
    .da_rsp_valid(da_rsp_valid),
    .vd_valid(vd_valid),
    .mrs_valid(mrs_valid),
    .err_valid(err_valid)
);

// The gate-level run has no bank internals to bind to
`ifndef DSY_GLS
bind dsy_data_bank dsy_data_bank_sva #(
    .ROW_W(BANK_ROW_W)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_row(in_row),
    .bank_ready(bank_ready),
    .vic_push(vic_push),
    .vic_pop(vic_pop),
    .vic_full(vic_full),
    .vic_empty(vic_empty),
    .vic_count(3'(vic_count)),
    .vic_rsv_q(3'(vic_rsv_q)),
    .issue(issue),
    .sel_wdirect(sel_wdirect),
    .sel_row(sel_row),
    .op_valid_s1(op_valid_s1),
    .op_rmw_s1(op_rmw_s1),
    .op_row_s1(op_row_s1),
    .op_valid_s2(op_valid_s2),
    .op_rmw_s2(op_rmw_s2),
    .op_row_s2(op_row_s2),
    .wr_valid_w(wr_valid_w),
    .at_in_valid(at_in_valid),
    .at_valid_a1(at_stage_valid[0]),
    .at_valid_a2(at_stage_valid[1]),
    .at_valid_a3(at_stage_valid[2]),
    .at_valid_w(at_valid_w),
    .at_row_a1(at_stage_rows[0+:BANK_ROW_W]),
    .at_row_a2(at_stage_rows[BANK_ROW_W+:BANK_ROW_W]),
    .at_row_a3(at_stage_rows[2*BANK_ROW_W+:BANK_ROW_W]),
    .op_at_s1(op_at_s1),
    .op_at_s2(op_at_s2),
    .sel_rmw(sel_rmw),
    .sel_read(sel_read),
    .mop_take(mop_take),
    .mop_cand_valid(mop_cand_valid),
    .mop_cand_row(mop_cand_row),
    .scrub_take(scrub_take),
    .scrub_valid_q(scrub_valid_q)
);

bind dsy_data_bank_scrub dsy_data_bank_scrub_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .scrub_push(scrub_push),
    .scrub_slot(4'(scrub_slot))
);

bind dsy_data_bank_event dsy_data_bank_event_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .op_valid_s2(op_valid_s2),
    .op_scrub_s2(op_scrub_s2),
    .single_s2(single_s2),
    .uncorr_s2(uncorr_s2),
    .ev_valid(ev_valid),
    .ev_uncorr(ev_uncorr)
);

bind dsy_data_bank_queue dsy_data_bank_queue_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_push(fifo_push),
    .fifo_pop(fifo_pop),
    .fifo_full(fifo_full),
    .fifo_empty(fifo_empty),
    .vic_done_q(vic_done_q),
    .head_valid(head_valid),
    .issue(issue),
    .in_valid(in_valid),
    .in_wr(in_wr),
    .in_vic(in_vic),
    .in_poison(in_poison),
    .in_vic_poison(in_vic_poison)
);
`endif

bind dsy_data_mop dsy_data_mop_sva #(
    .SLOTS(SLOTS),
    .MOP_W(MOP_W),
    .FILL_WAIT(FILL_WAIT)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .accept(accept),
    .pop(pop),
    .count_q(4'(count_q)),
    .ent_valid_q(ent_valid_q),
    .ent_issued_q(ent_issued_q),
    .ent_done_q(ent_done_q),
    .head_q(head_q),
    .head_issued(head_issued),
    .take(take),
    .cand_valid(cand_valid),
    .cand_idx(cand_idx),
    .wr_valid(wr_valid),
    .wr_idx(wr_idx),
    .block(block)
);

bind dsy_data_rsp_join dsy_data_rsp_join_sva #(
    .SLOTS (SLOTS),
    .SLOT_W(SLOT_W)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc_valid),
    .alloc_idx(alloc_idx),
    .slot_free(slot_free),
    .valid_q(valid_q),
    .need_q(need_q),
    .got_q(got_q),
    .wr_valid(wr_valid),
    .wr_slot(wr_slot),
    .out_valid_q(out_valid_q),
    .out_slot_q(out_slot_q)
);
