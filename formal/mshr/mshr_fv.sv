// Proof harness of the MSHR file at 4 entries and 2 partitions
module dsy_mshr_fv (
    input clk
);

  localparam CAPACITY_KIB = 128;
  localparam NUM_WAYS = 8;
  localparam NUM_PORTS = 4;
  localparam NUM_MSHRS = 4;
  localparam NUM_PARTS = 2;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam NUM_IDS = 2 * NUM_MSHRS;
  localparam NUM_TAGS = 8;

  // Reset for the first cycle only
  reg init_q = 1'b0;
  always @(posedge clk) init_q <= 1'b1;
  wire rst_n = init_q;

  // Free choices of the environment
  (* anyseq *) reg env_go;
  (* anyseq *) reg env_hold;
  (* anyseq *) reg [1:0] env_line;
  (* anyseq *) reg env_half;
  (* anyseq *) reg env_part;
  (* anyseq *) reg [SRC_W-1:0] env_src;
  (* anyseq *) reg [WAY_W-1:0] env_way;
  (* anyseq *) reg env_rd_ready;
  (* anyseq *) reg env_mr_go;
  (* anyseq *) reg [2:0] env_mr_id;
  (* anyseq *) reg env_mr_err;
  (* anyseq *) reg env_mop_ready;
  (* anyseq *) reg env_aux_ready;
  (* anyseq *) reg env_cmt;
  (* anyseq *) reg [1:0] env_cmt_idx;
  (* anyseq *) reg [1:0] env_credit;
  (* anyseq *) reg [NUM_PORTS+1:0] env_iss;
  (* anyconst *) reg [QUOTA_W-1:0] quota0;
  (* anyconst *) reg [QUOTA_W-1:0] quota1;

  // DUT
  wire lk_valid;
  wire [LINE_W-1:0] lk_line;
  wire lk_ms_hit;
  wire [MSHR_W-1:0] lk_ms_idx;
  wire [3:0] lk_ms_pend;
  wire [1:0] lk_ms_merge_ok;
  wire [1:0] lk_ms_full;
  wire [NUM_WAYS-1:0] lk_ms_way_lock;
  wire ms_free_valid;
  wire [MSHR_W-1:0] ms_free_idx;
  wire [MAX_PARTS-1:0] ms_part_avail;
  reg ma_valid;
  reg ma_new;
  reg [MSHR_W-1:0] ma_idx;
  reg [3:0] ma_pend;
  reg [1:0] ma_fetch;
  reg ma_rd_valid;
  wire ev_ms_fill_valid;
  wire [MSHR_W-1:0] ev_ms_fill_idx;
  wire ev_ms_fill_half;
  wire ev_ms_free_valid;
  wire [MSHR_W-1:0] ev_ms_free_idx;
  wire rd_valid;
  wire [MEM_ID_W-1:0] rd_id;
  wire [LINE_W-1:0] rd_line;
  wire rd_half;
  wire [PART_W-1:0] rd_part;
  wire mr_valid;
  wire mr_ready;
  wire [MEM_ID_W-1:0] mr_id;
  wire mr_err;
  wire mop_valid;
  wire mop_kind;
  wire [MSHR_W-1:0] mop_tag;
  wire [SET_W-1:0] mop_set;
  wire [WAY_W-1:0] mop_way;
  wire [LINE_W-1:0] mop_line;
  wire mop_half;
  wire [HALF_W-1:0] mop_data;
  wire [POISON_W-1:0] mop_poison;
  wire [63:0] mop_keep;
  reg mrs_valid_q;
  reg [MSHR_W-1:0] mrs_tag_q;
  reg mrs_half_q;
  wire ms_rsp_valid;
  wire [SRC_W-1:0] ms_rsp_src;
  wire [RID_W-1:0] ms_rsp_rid;
  wire [HALF_W-1:0] ms_rsp_data;
  wire [POISON_W-1:0] ms_rsp_poison;
  wire ms_rsp_err;
  wire [NUM_SRCS-1:0] ms_rsv;
  wire aux_valid;
  wire [OP_W-1:0] aux_op;
  wire cmt_valid;
  wire err_valid;
  wire [ADDR_W-1:0] err_addr;

  // Operation between lookup and commit, one at a time. It commits one to three cycles
  // after its lookup, as in the tag pipeline, and the MSHR events before its commit
  // cycle reach it: a free turns its hit into a miss, and a fill sends it back.
  reg op_q;
  reg [1:0] op_age_q;
  reg cap_hit_q;
  reg [MSHR_W-1:0] cap_idx_q;
  reg [3:0] cap_pend_q;
  reg [1:0] cap_merge_ok_q;
  reg [1:0] cap_full_q;
  reg [NUM_WAYS-1:0] cap_lock_q;
  reg [1:0] op_line_q;
  reg op_half_q;
  reg op_part_q;
  reg [SRC_W-1:0] op_src_q;
  reg [RID_W-1:0] rid_next_q;

  assign lk_valid = rst_n & ~op_q & env_go;
  assign lk_line  = {{(LINE_W - 2) {1'b0}}, env_line};

  // Harness view of the entries and of the waiting reads
  reg [NUM_MSHRS-1:0] live_q;
  reg [1:0] live_line_q[0:NUM_MSHRS-1];
  reg live_part_q[0:NUM_MSHRS-1];
  reg [NUM_TAGS-1:0] wait_q;
  reg [SRC_W-1:0] wait_src_q[0:NUM_TAGS-1];
  reg [MSHR_W-1:0] wait_entry_q[0:NUM_TAGS-1];
  reg [NUM_IDS-1:0] mem_out_q;
  reg mr_hold_q;
  reg [2:0] mr_id_q;
  reg mr_err_q;
  reg [NUM_MSHRS-1:0] repair_q;
  reg wait_half_q[0:NUM_TAGS-1];
  reg [NUM_IDS-1:0] failed_q;
  reg [NUM_IDS-1:0] rep_named_q;
  reg [NUM_IDS-1:0] rep_done_q;
  reg [1:0] wait_at_lookup_q;

  // Lookup answer: the registered one in the first cycle, then the captured one
  wire first = op_age_q == 2'd0;
  wire v_hit = first ? lk_ms_hit : cap_hit_q;
  wire [MSHR_W-1:0] v_idx = first ? lk_ms_idx : cap_idx_q;
  wire [3:0] v_pend = first ? lk_ms_pend : cap_pend_q;
  wire [1:0] v_merge_ok = first ? lk_ms_merge_ok : cap_merge_ok_q;
  wire [1:0] v_full = first ? lk_ms_full : cap_full_q;
  wire [NUM_WAYS-1:0] v_lock = first ? lk_ms_way_lock : cap_lock_q;
  wire op_wait = op_q & env_hold & (op_age_q != 2'd2);
  wire seen_free = op_wait & v_hit & ev_ms_free_valid & (ev_ms_free_idx == v_idx);
  wire seen_fill = op_wait & v_hit & ev_ms_fill_valid & (ev_ms_fill_idx == v_idx);

  // Commit decision. As in the commit stage, a merge that adds no fetch names no
  // pending sectors.
  wire [3:0] half_sectors = op_half_q ? 4'b1100 : 4'b0011;
  wire [3:0] pend_here = v_pend & half_sectors;
  wire tag_free = ~wait_q[rid_next_q[2:0]];
  wire op_go = op_q & ~op_wait;
  wire do_merge = op_go & v_hit & ~v_full[op_half_q] & v_merge_ok[op_half_q] & tag_free;
  wire do_alloc = op_go & ~v_hit & ms_free_valid & ms_part_avail[op_part_q] &
      ~v_lock[env_way] & tag_free;

  always @(*) begin
    ma_valid = do_merge | do_alloc;
    ma_new = do_alloc;
    ma_idx = do_alloc ? ms_free_idx : v_idx;
    ma_fetch = (do_alloc | (pend_here == 4'b0000)) ? (op_half_q ? 2'b10 : 2'b01) : 2'b00;
    ma_pend = (ma_fetch != 2'b00) ? half_sectors : 4'b0000;
    ma_rd_valid = ma_valid;
  end

  // Memory: a read may answer from the cycle its request is taken, and a beat is held
  // until taken. The slice's memory port always takes longer, so answering in that
  // cycle only adds cases, and it takes a cycle off every fetch of a trace.
  wire [NUM_IDS-1:0] mem_ask = mem_out_q |
      ({{(NUM_IDS - 1) {1'b0}}, rd_valid & env_rd_ready} << rd_id[2:0]);
  assign mr_valid = mr_hold_q | (env_mr_go & mem_ask[env_mr_id]);
  assign mr_id = {{(MEM_ID_W - 3) {1'b0}}, mr_hold_q ? mr_id_q : env_mr_id};
  assign mr_err = mr_hold_q ? mr_err_q : env_mr_err;

  // Repairs commit some time after they are taken
  assign cmt_valid = env_cmt & repair_q[env_cmt_idx];

  dsy_mshr #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ms_quota({{(6 * QUOTA_W) {1'b0}}, quota1, quota0}),
      .lk_valid(lk_valid),
      .lk_line(lk_line),
      .lk_ms_hit(lk_ms_hit),
      .lk_ms_idx(lk_ms_idx),
      .lk_ms_pend(lk_ms_pend),
      .lk_ms_merge_ok(lk_ms_merge_ok),
      .lk_ms_full(lk_ms_full),
      .lk_ms_way_lock(lk_ms_way_lock),
      .ms_free_valid(ms_free_valid),
      .ms_free_idx(ms_free_idx),
      .ms_part_avail(ms_part_avail),
      .ma_valid(ma_valid),
      .ma_new(ma_new),
      .ma_idx(ma_idx),
      .ma_line({{(LINE_W - 2) {1'b0}}, op_line_q}),
      .ma_way(env_way),
      .ma_part({2'b00, op_part_q}),
      .ma_pend(ma_pend),
      .ma_fetch(ma_fetch),
      .ma_keep(128'd0),
      .ma_rd_valid(ma_rd_valid),
      .ma_rd_src(op_src_q),
      .ma_rd_rid(rid_next_q),
      .ma_rd_half(op_half_q),
      .ev_ms_fill_valid(ev_ms_fill_valid),
      .ev_ms_fill_idx(ev_ms_fill_idx),
      .ev_ms_fill_half(ev_ms_fill_half),
      .ev_ms_free_valid(ev_ms_free_valid),
      .ev_ms_free_idx(ev_ms_free_idx),
      .rd_valid(rd_valid),
      .rd_ready(env_rd_ready),
      .rd_id(rd_id),
      .rd_line(rd_line),
      .rd_half(rd_half),
      .rd_part(rd_part),
      .mr_valid(mr_valid),
      .mr_ready(mr_ready),
      .mr_id(mr_id),
      .mr_data({MEM_DATA_W{1'b0}}),
      .mr_poison({POISON_W{1'b0}}),
      .mr_err(mr_err),
      .mop_valid(mop_valid),
      .mop_ready(env_mop_ready),
      .mop_kind(mop_kind),
      .mop_tag(mop_tag),
      .mop_set(mop_set),
      .mop_way(mop_way),
      .mop_line(mop_line),
      .mop_half(mop_half),
      .mop_data(mop_data),
      .mop_poison(mop_poison),
      .mop_keep(mop_keep),
      .mrs_valid(mrs_valid_q),
      .mrs_tag(mrs_tag_q),
      .mrs_half(mrs_half_q),
      .mrs_data({HALF_W{1'b0}}),
      .mrs_poison({POISON_W{1'b0}}),
      .ms_rsp_valid(ms_rsp_valid),
      .ms_rsp_src(ms_rsp_src),
      .ms_rsp_rid(ms_rsp_rid),
      .ms_rsp_data(ms_rsp_data),
      .ms_rsp_poison(ms_rsp_poison),
      .ms_rsp_err(ms_rsp_err),
      .rsp_credit({NUM_SRCS{{6'd0, env_credit}}}),
      .iss_rsv(env_iss),
      .ms_rsv(ms_rsv),
      .aux_valid(aux_valid),
      .aux_op(aux_op),
      .aux_ready(env_aux_ready),
      .cmt_valid(cmt_valid),
      .cmt_cls(CLS_AUX),
      .cmt_src(SRC_REPAIR),
      .cmt_rid({5'd0, env_cmt_idx}),
      .cmt_done(1'b1),
      .err_valid(err_valid),
      .err_addr(err_addr)
  );

  wire merge_now = ma_valid & ~ma_new;
  wire freeing = ev_ms_free_valid & ~(merge_now & (ma_idx == ev_ms_free_idx));
  wire [2:0] tag = rid_next_q[2:0];
  integer i;
  integer j;

  // Environment and harness state
  always @(posedge clk) begin
    if (!rst_n) begin
      op_q <= 1'b0;
      op_age_q <= 2'd0;
      rid_next_q <= {RID_W{1'b0}};
      failed_q <= {NUM_IDS{1'b0}};
      rep_named_q <= {NUM_IDS{1'b0}};
      rep_done_q <= {NUM_IDS{1'b0}};
      live_q <= {NUM_MSHRS{1'b0}};
      wait_q <= {NUM_TAGS{1'b0}};
      mem_out_q <= {NUM_IDS{1'b0}};
      mr_hold_q <= 1'b0;
      repair_q <= {NUM_MSHRS{1'b0}};
      mrs_valid_q <= 1'b0;
    end else begin
      op_q <= lk_valid | (op_wait & ~seen_fill);
      op_age_q <= op_wait ? op_age_q + 2'd1 : 2'd0;
      if (op_wait) begin
        cap_hit_q <= v_hit & ~seen_free;
        cap_idx_q <= v_idx;
        cap_pend_q <= v_pend;
        cap_merge_ok_q <= v_merge_ok;
        cap_full_q <= v_full;
        cap_lock_q <= v_lock;
      end
      if (lk_valid) begin
        op_line_q <= env_line;
        op_half_q <= env_half;
        op_part_q <= env_part;
        op_src_q  <= (env_src < NUM_SRCS) ? env_src : {SRC_W{1'b0}};
      end

      if (ms_rsp_valid) wait_q[ms_rsp_rid[2:0]] <= 1'b0;
      if (ma_rd_valid) begin
        wait_q[tag] <= 1'b1;
        wait_src_q[tag] <= op_src_q;
        wait_entry_q[tag] <= ma_idx;
        wait_half_q[tag] <= op_half_q;
        rid_next_q <= {{(RID_W - 3) {1'b0}}, tag + 3'd1};
      end

      if (freeing) live_q[ev_ms_free_idx] <= 1'b0;
      if (ma_valid && ma_new) begin
        failed_q[2*ma_idx+:2] <= 2'b00;
        rep_named_q[2*ma_idx+:2] <= 2'b00;
        rep_done_q[2*ma_idx+:2] <= 2'b00;
        live_q[ma_idx] <= 1'b1;
        live_line_q[ma_idx] <= op_line_q;
        live_part_q[ma_idx] <= op_part_q;
      end

      if (rd_valid && env_rd_ready) mem_out_q[rd_id[2:0]] <= 1'b1;
      if (mr_valid && mr_ready) mem_out_q[mr_id[2:0]] <= 1'b0;
      if (mr_valid && mr_ready && mr_err) failed_q[mr_id[2:0]] <= 1'b1;
      mr_hold_q <= mr_valid & ~mr_ready;
      mr_id_q   <= mr_id[2:0];
      mr_err_q  <= mr_err;

      // Halves a repair names, from its sector masks (no byte is kept at a fetch here)
      if (aux_valid && env_aux_ready) begin
        repair_q[aux_op[OP_RID_LO+:2]] <= 1'b1;
        rep_named_q[2*aux_op[OP_RID_LO+:2]+:2] <= aux_halves;
      end
      if (cmt_valid) begin
        repair_q[env_cmt_idx] <= 1'b0;
        rep_done_q[2*env_cmt_idx+:2] <= rep_done_q[2*env_cmt_idx+:2] |
            rep_named_q[2*env_cmt_idx+:2];
      end

      // Waiting reads of each half of the looked-up line
      wait_at_lookup_q <= 2'b00;
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        if (lk_valid && wait_q[i] && live_q[wait_entry_q[i]] &&
            live_line_q[wait_entry_q[i]] == env_line) begin
          wait_at_lookup_q[wait_half_q[i]] <= 1'b1;
        end
      end

      mrs_valid_q <= mop_valid & env_mop_ready;
      mrs_tag_q   <= mop_tag;
      mrs_half_q  <= mop_half;
    end
  end

  wire [1:0] aux_halves = {|aux_op[OP_MASK_LO+2+:2], |aux_op[OP_MASK_LO+:2]};
  wire [3:0] wait_sectors = {{2{wait_at_lookup_q[1]}}, {2{wait_at_lookup_q[0]}}};

  // Properties
  reg  [3:0] owned0;
  reg  [3:0] owned1;

  always @(*) begin
    owned0 = 4'd0;
    owned1 = 4'd0;
    for (i = 0; i < NUM_MSHRS; i = i + 1) begin
      if (live_q[i] && !live_part_q[i]) owned0 = owned0 + 4'd1;
      if (live_q[i] && live_part_q[i]) owned1 = owned1 + 4'd1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // One MSHR per line
      for (i = 0; i < NUM_MSHRS; i = i + 1) begin
        for (j = i + 1; j < NUM_MSHRS; j = j + 1) begin
          assert (!(live_q[i] && live_q[j] && live_line_q[i] == live_line_q[j]));
        end
        if (ma_valid && ma_new) assert (!(live_q[i] && live_line_q[i] == op_line_q));
      end
      if (ma_valid && ma_new) assert (!live_q[ma_idx]);
      if (ev_ms_free_valid) assert (live_q[ev_ms_free_idx]);
      if (ev_ms_fill_valid) assert (live_q[ev_ms_fill_idx]);

      // Every waiting read answered exactly once, and none lost with its entry
      if (ms_rsp_valid) begin
        assert (wait_q[ms_rsp_rid[2:0]]);
        assert (wait_src_q[ms_rsp_rid[2:0]] == ms_rsp_src);
        assert (ms_rsp_rid[RID_W-1:3] == 0);
      end
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        if (freeing && wait_q[i]) assert (wait_entry_q[i] != ev_ms_free_idx);
      end

      // A half with a waiting read shows both its sectors pending, so writes wait
      if (op_q && first && wait_at_lookup_q != 2'b00) begin
        assert (lk_ms_hit);
        assert ((lk_ms_pend & wait_sectors) == wait_sectors);
      end

      // Every failed half is repaired, and the entry frees only after that commit
      if (aux_valid && env_aux_ready) begin
        assert (aux_halves != 2'b00);
        assert ((aux_halves & ~failed_q[2*aux_op[OP_RID_LO+:2]+:2]) == 2'b00);
      end
      if (freeing)
        assert ((failed_q[2*ev_ms_free_idx+:2] & ~rep_done_q[2*ev_ms_free_idx+:2]) == 2'b00);

      // Quota never exceeded
      assert ({4'd0, owned0} <= quota0);
      assert ({4'd0, owned1} <= quota1);
      if (ms_part_avail[0]) assert ({4'd0, owned0} < quota0);
      if (ms_part_avail[1]) assert ({4'd0, owned1} < quota1);
      assert (ms_part_avail[MAX_PARTS-1:NUM_PARTS] == 0);

      // The environment reaches the interesting cases
      cover (ms_rsp_valid && !ms_rsp_err);
      cover (ms_rsp_valid && ms_rsp_err);
      cover (freeing);
      cover (ev_ms_fill_valid);
      cover (ma_valid && !ma_new && ma_fetch != 2'b00);
      cover (cmt_valid);
      cover (merge_now && ma_rd_valid && ev_ms_fill_valid && ev_ms_fill_idx == ma_idx &&
             ev_ms_fill_half == op_half_q);
      cover (aux_valid && env_aux_ready && rep_done_q[2*aux_op[OP_RID_LO+:2]+:2] != 2'b00);
    end
  end

endmodule
