// Banked data array. Every commit-stage access is split into per-sector work for the
// eight bank queues, victim reads first, and the banks return sectors that are joined
// into one read response per cycle. MSHR fills and reads wait in their own table and
// take bank cycles the queues leave free. Victim data and ECC events leave one per cycle.
// Poison comes in with the host's write-back halves and goes out with grant reads.
module dsy_data_array (
    clk,
    rst_n,
    da_bank_ready,
    dop_valid,
    dop_kind,
    dop_set,
    dop_way,
    dop_line,
    dop_half,
    dop_mask,
    dop_vmask,
    dop_data,
    dop_src,
    dop_rid,
    dop_aop,
    dop_atype,
    dop_cmp,
    dop_part,
    dop_vic_valid,
    dop_vic_idx,
    dop_vic_line,
    dop_vic_sectors,
    dop_vic_vmask,
    da_rsp_valid,
    da_rsp_src,
    da_rsp_rid,
    da_rsp_data,
    da_rsp_poison,
    vd_valid,
    vd_idx,
    vd_sector,
    vd_data,
    vd_poison,
    mop_valid,
    mop_ready,
    mop_kind,
    mop_tag,
    mop_set,
    mop_way,
    mop_line,
    mop_half,
    mop_data,
    mop_poison,
    mop_keep,
    mrs_valid,
    mrs_tag,
    mrs_half,
    mrs_data,
    mrs_poison,
    err_valid,
    err_uncorr,
    err_addr,
    err_syn,
    err_corr_cnt,
    err_uncorr_cnt
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  // Kept for the common parameter list; the array does not depend on partitions
  /* verilator lint_off UNUSEDPARAM */
  parameter NUM_PARTS = 8;
  /* verilator lint_on UNUSEDPARAM */

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  // Clock and reset
  input clk;
  input rst_n;

  // Commit-stage operation
  output [NUM_BANKS-1:0] da_bank_ready;
  input dop_valid;
  input [DOP_W-1:0] dop_kind;
  input [SET_W-1:0] dop_set;
  input [WAY_W-1:0] dop_way;
  input [LINE_W-1:0] dop_line;
  input dop_half;
  input [64-1:0] dop_mask;
  input [64-1:0] dop_vmask;
  input [HALF_W-1:0] dop_data;
  input [SRC_W-1:0] dop_src;
  input [RID_W-1:0] dop_rid;
  input [AOP_W-1:0] dop_aop;
  input [ATYPE_W-1:0] dop_atype;
  input [64-1:0] dop_cmp;
  input [PART_W-1:0] dop_part;
  input dop_vic_valid;
  input [VIC_ID_W-1:0] dop_vic_idx;
  input [LINE_W-1:0] dop_vic_line;
  input [4-1:0] dop_vic_sectors;
  input [128-1:0] dop_vic_vmask;

  // Read responses
  output da_rsp_valid;
  output [SRC_W-1:0] da_rsp_src;
  output [RID_W-1:0] da_rsp_rid;
  output [HALF_W-1:0] da_rsp_data;
  output [POISON_W-1:0] da_rsp_poison;

  // Victim data to the write-back buffer
  output vd_valid;
  output [VIC_ID_W-1:0] vd_idx;
  output [2-1:0] vd_sector;
  output [SECTOR_W-1:0] vd_data;
  output [4-1:0] vd_poison;

  // MSHR fills and reads
  input mop_valid;
  output mop_ready;
  input mop_kind;
  input [MSHR_W-1:0] mop_tag;
  input [SET_W-1:0] mop_set;
  input [WAY_W-1:0] mop_way;
  input [LINE_W-1:0] mop_line;
  input mop_half;
  input [HALF_W-1:0] mop_data;
  input [POISON_W-1:0] mop_poison;
  input [64-1:0] mop_keep;
  output mrs_valid;
  output [MSHR_W-1:0] mrs_tag;
  output mrs_half;
  output [HALF_W-1:0] mrs_data;
  output [POISON_W-1:0] mrs_poison;

  // ECC event
  output err_valid;
  output err_uncorr;
  output [ADDR_W-1:0] err_addr;
  output [ERR_SYN_W-1:0] err_syn;
  output [BANK_W:0] err_corr_cnt;
  output [BANK_W:0] err_uncorr_cnt;


  localparam QUEUE_DEPTH = 4;
  localparam RSP_SLOTS = 8;
  localparam RSP_SLOT_W = 3;
  localparam MOP_SLOTS = 8;
  localparam MOP_W = 3;
  localparam VIC_DEPTH = 2;
  localparam FILL_WAIT = 16;
  localparam SCRUB_WAIT = 64;
  localparam SCRUB_DEPTH = 4;

  // Check-bit pattern of the poison codeword. It has weight seven, so its syndrome is
  // odd and matches no column, and with one more flipped bit it is still even and
  // nonzero: a poisoned word stays uncorrectable under any single further error.
  localparam [7:0] POISON_CHECK = 8'h7f;

  integer b;
  genvar gb;

  // Ports open one cycle after reset
  reg live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // The array does not depend on the partition
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PART_W-1:0] part_unused;
  assign part_unused = dop_part;
  /* verilator lint_on UNUSEDSIGNAL */

  // Commit-stage work per bank
  wire dop_bank_x;
  wire [BANK_ROW_W-1:0] dop_row;
  wire dop_rd;
  wire dop_wr;
  wire dop_at;
  wire dop_hcpl;
  wire dop_grant;
  wire [POISON_W-1:0] dop_poison;
  wire [2-1:0] dop_need;
  wire [RSP_SLOT_W-1:0] rsp_alloc_idx;
  wire rsp_slot_free;

  assign dop_bank_x = dop_way[0] ^ dop_set[0];
  assign dop_row = {dop_set, dop_way[WAY_W-1:1]};
  assign dop_rd = (dop_kind == DOP_READ);
  assign dop_wr = (dop_kind == DOP_WRITE);
  assign dop_at = (dop_kind == DOP_ATOMIC);

  // Host write-back halves carry their poison above the tag in the compare field, and
  // grant reads use the upper half of the victim index space
  assign dop_hcpl = (dop_src == SRC_HCPL);
  assign dop_poison = dop_cmp[OP_HPOISON_LO-OP_CMP_LO+:POISON_W];
  assign dop_grant = dop_vic_idx[VIC_ID_W-1];

  assign dop_need = {|dop_mask[32+:32], |dop_mask[0+:32]};

  wire [NUM_BANKS-1:0] in_valid;
  wire [NUM_BANKS-1:0] in_vic;
  wire [NUM_BANKS*4-1:0] in_vic_check;
  wire [NUM_BANKS-1:0] in_rd;
  wire [NUM_BANKS-1:0] in_wr;
  wire [NUM_BANKS-1:0] in_rmw;
  wire [NUM_BANKS-1:0] in_at;
  wire [NUM_BANKS*SECTOR_W-1:0] in_data;
  wire [NUM_BANKS*4-1:0] in_check;
  wire [NUM_BANKS*4-1:0] in_poison;
  wire [NUM_BANKS*4-1:0] in_vic_poison;

  generate
    for (gb = 0; gb < NUM_BANKS; gb = gb + 1) begin : gen_in
      localparam [BANK_W-1:0] BANK = gb;
      localparam [1:0] SECTOR = BANK[2:1];
      localparam PART = BANK[1];
      wire [SECTOR_BYTES-1:0] mask;
      wire [SECTOR_BYTES-1:0] vmask;
      wire [SECTOR_BYTES-1:0] vic_vmask;
      wire own;
      wire [4-1:0] word_rmw;
      wire [4-1:0] word_any;
      reg [63:0] operand_word;

      assign mask = dop_mask[SECTOR_BYTES*PART+:SECTOR_BYTES];
      assign vmask = dop_vmask[SECTOR_BYTES*PART+:SECTOR_BYTES];
      assign vic_vmask = dop_vic_vmask[SECTOR_BYTES*SECTOR+:SECTOR_BYTES];
      assign own = (dop_rd || dop_wr || dop_at) && (dop_half == BANK[2]) && (|mask);
      assign in_vic[gb] = dop_vic_valid && dop_vic_sectors[SECTOR];
      assign in_valid[gb] = dop_valid && (dop_bank_x == BANK[0]) && (own || in_vic[gb]);
      assign in_rd[gb] = own && dop_rd;
      assign in_wr[gb] = own && dop_wr;
      assign in_at[gb] = own && dop_at;

      // A write that leaves valid bytes of a word unwritten must read the word first. Only
      // those words are checked, since a word whose valid bytes are all rewritten is new.
      genvar gw;
      for (gw = 0; gw < 4; gw = gw + 1) begin : gen_word
        wire [7:0] word_mask;
        wire [7:0] word_valid;
        wire keeps_old;

        assign word_mask = mask[8*gw+:8];
        assign word_valid = vmask[8*gw+:8];
        assign keeps_old = (word_valid & ~word_mask) != 8'h00;
        assign word_rmw[gw] = (word_mask != 8'h00) && keeps_old;
        assign word_any[gw] = (word_mask != 8'h00);
        assign in_check[4*gb+gw] = dop_wr ? keeps_old : (dop_at ? word_any[gw] : (word_valid != 8'h00));
        assign in_vic_check[4*gb+gw] = (vic_vmask[8*gw+:8] != 8'h00);
        assign in_poison[4*gb+gw] = in_wr[gb] && dop_hcpl && dop_poison[4*PART+gw];

        // A grant reads under a mask that is not full only after its own fetch failed. A
        // word with any byte left undefined then goes to the host poisoned.
        assign in_vic_poison[4*gb+gw] = in_vic[gb] && dop_grant && (vic_vmask[8*gw+:8] != 8'hff);
      end

      assign in_rmw[gb] = |word_rmw;

      // An atomic carries its operand word in word 0 and its compare value in word 1
      always @(*) begin : pick_operand
        integer k;
        operand_word = 64'd0;
        for (k = 0; k < 4; k = k + 1) begin
          if (word_any[k]) begin
            operand_word = dop_data[SECTOR_W*PART+64*k+:64];
          end
        end
      end

      assign in_data[SECTOR_W*gb+:SECTOR_W] = dop_at ? {128'd0, dop_cmp, operand_word} :
          dop_data[SECTOR_W*PART+:SECTOR_W];
    end
  endgenerate

  // Response slots
  wire [NUM_BANKS-1:0] rsp_wr_valid;
  wire [NUM_BANKS*RSP_SLOT_W-1:0] rsp_wr_slot;
  wire [NUM_BANKS*SECTOR_W-1:0] rsp_wr_data;
  wire [NUM_BANKS*4-1:0] rsp_wr_poison;

  dsy_data_rsp_join #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .SLOTS(RSP_SLOTS),
      .SLOT_W(RSP_SLOT_W)
  ) u_rsp_join (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(dop_valid && (dop_rd || dop_at)),
      .alloc_need(dop_need),
      .alloc_src(dop_src),
      .alloc_rid(dop_rid),
      .alloc_idx(rsp_alloc_idx),
      .slot_free(rsp_slot_free),
      .wr_valid(rsp_wr_valid),
      .wr_slot(rsp_wr_slot),
      .wr_data(rsp_wr_data),
      .wr_poison(rsp_wr_poison),
      .da_rsp_valid(da_rsp_valid),
      .da_rsp_src(da_rsp_src),
      .da_rsp_rid(da_rsp_rid),
      .da_rsp_data(da_rsp_data),
      .da_rsp_poison(da_rsp_poison)
  );

  // MSHR work
  wire [NUM_BANKS-1:0] mop_cand_valid;
  wire [NUM_BANKS*MOP_W-1:0] mop_cand_idx;
  wire [NUM_BANKS-1:0] mop_cand_read;
  wire [NUM_BANKS*BANK_ROW_W-1:0] mop_cand_row;
  wire [NUM_BANKS*LINE_W-1:0] mop_cand_line;
  wire [NUM_BANKS*SECTOR_W-1:0] mop_cand_data;
  wire [NUM_BANKS*SECTOR_BYTES-1:0] mop_cand_keep;
  wire [NUM_BANKS*4-1:0] mop_cand_poison;
  wire [NUM_BANKS-1:0] mop_take;
  wire [NUM_BANKS-1:0] mop_block;
  wire [NUM_BANKS-1:0] mop_wr_valid;
  wire [NUM_BANKS*MOP_W-1:0] mop_wr_idx;
  wire [NUM_BANKS*SECTOR_W-1:0] mop_wr_data;
  wire [NUM_BANKS*4-1:0] mop_wr_poison;

  dsy_data_mop #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .SLOTS(MOP_SLOTS),
      .MOP_W(MOP_W),
      .FILL_WAIT(FILL_WAIT)
  ) u_mop (
      .clk(clk),
      .rst_n(rst_n),
      .live(live_q),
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
      .cand_valid(mop_cand_valid),
      .cand_idx(mop_cand_idx),
      .cand_read(mop_cand_read),
      .cand_row(mop_cand_row),
      .cand_line(mop_cand_line),
      .cand_data(mop_cand_data),
      .cand_keep(mop_cand_keep),
      .cand_poison(mop_cand_poison),
      .take(mop_take),
      .block(mop_block),
      .wr_valid(mop_wr_valid),
      .wr_idx(mop_wr_idx),
      .wr_data(mop_wr_data),
      .wr_poison(mop_wr_poison),
      .mrs_valid(mrs_valid),
      .mrs_tag(mrs_tag),
      .mrs_half(mrs_half),
      .mrs_data(mrs_data),
      .mrs_poison(mrs_poison)
  );

  // Banks
  wire [NUM_BANKS-1:0] bank_ready;
  wire [NUM_BANKS-1:0] vic_avail;
  wire [NUM_BANKS-1:0] vic_pop;
  wire [NUM_BANKS*VIC_ID_W-1:0] vic_idx;
  wire [NUM_BANKS*SECTOR_W-1:0] vic_data;
  wire [NUM_BANKS*4-1:0] vic_poison;
  wire [NUM_BANKS-1:0] ev_valid;
  wire [NUM_BANKS-1:0] ev_uncorr;
  wire [NUM_BANKS*ADDR_W-1:0] ev_addr;
  wire [NUM_BANKS*ERR_SYN_W-1:0] ev_syn;

  generate
    for (gb = 0; gb < NUM_BANKS; gb = gb + 1) begin : gen_bank
      localparam [BANK_W-1:0] BANK_ID = gb;

      dsy_data_bank #(
          .CAPACITY_KIB(CAPACITY_KIB),
          .NUM_WAYS(NUM_WAYS),
          .NUM_PORTS(NUM_PORTS),
          .NUM_MSHRS(NUM_MSHRS),
          .BANK(gb),
          .QUEUE_DEPTH(QUEUE_DEPTH),
          .RSP_SLOT_W(RSP_SLOT_W),
          .MOP_W(MOP_W),
          .VIC_DEPTH(VIC_DEPTH),
          .SCRUB_WAIT(SCRUB_WAIT),
          .SCRUB_DEPTH(SCRUB_DEPTH),
          .POISON_CHECK(POISON_CHECK)
      ) u_bank (
          .clk(clk),
          .rst_n(rst_n),
          .bank_ready(bank_ready[gb]),
          .in_valid(in_valid[gb]),
          .in_row(dop_row),
          .in_vic(in_vic[gb]),
          .in_vic_check(in_vic_check[4*gb+:4]),
          .in_vic_idx(dop_vic_idx),
          .in_vic_line(dop_vic_line),
          .in_rd(in_rd[gb]),
          .in_wr(in_wr[gb]),
          .in_rmw(in_rmw[gb]),
          .in_at(in_at[gb]),
          .in_aop(dop_aop),
          .in_atype(dop_atype),
          .in_mask(dop_mask[SECTOR_BYTES*BANK_ID[1]+:SECTOR_BYTES]),
          .in_check(in_check[4*gb+:4]),
          .in_poison(in_poison[4*gb+:4]),
          .in_vic_poison(in_vic_poison[4*gb+:4]),
          .in_data(in_data[SECTOR_W*gb+:SECTOR_W]),
          .in_slot(rsp_alloc_idx),
          .in_line(dop_line),
          .mop_cand_valid(mop_cand_valid[gb]),
          .mop_cand_idx(mop_cand_idx[MOP_W*gb+:MOP_W]),
          .mop_cand_read(mop_cand_read[gb]),
          .mop_cand_row(mop_cand_row[BANK_ROW_W*gb+:BANK_ROW_W]),
          .mop_cand_line(mop_cand_line[LINE_W*gb+:LINE_W]),
          .mop_cand_data(mop_cand_data[SECTOR_W*gb+:SECTOR_W]),
          .mop_cand_keep(mop_cand_keep[SECTOR_BYTES*gb+:SECTOR_BYTES]),
          .mop_cand_poison(mop_cand_poison[4*gb+:4]),
          .mop_take(mop_take[gb]),
          .mop_block(mop_block[gb]),
          .rsp_wr_valid(rsp_wr_valid[gb]),
          .rsp_wr_slot(rsp_wr_slot[RSP_SLOT_W*gb+:RSP_SLOT_W]),
          .rsp_wr_data(rsp_wr_data[SECTOR_W*gb+:SECTOR_W]),
          .rsp_wr_poison(rsp_wr_poison[4*gb+:4]),
          .mop_wr_valid(mop_wr_valid[gb]),
          .mop_wr_idx(mop_wr_idx[MOP_W*gb+:MOP_W]),
          .mop_wr_data(mop_wr_data[SECTOR_W*gb+:SECTOR_W]),
          .mop_wr_poison(mop_wr_poison[4*gb+:4]),
          .vic_avail(vic_avail[gb]),
          .vic_pop(vic_pop[gb]),
          .vic_idx(vic_idx[VIC_ID_W*gb+:VIC_ID_W]),
          .vic_data(vic_data[SECTOR_W*gb+:SECTOR_W]),
          .vic_poison(vic_poison[4*gb+:4]),
          .ev_valid(ev_valid[gb]),
          .ev_uncorr(ev_uncorr[gb]),
          .ev_addr(ev_addr[ADDR_W*gb+:ADDR_W]),
          .ev_syn(ev_syn[ERR_SYN_W*gb+:ERR_SYN_W])
      );
    end
  endgenerate

  // A read needs a response slot, so every bank closes when none is left
  assign da_bank_ready = {NUM_BANKS{live_q && rsp_slot_free}} & bank_ready;

  // Victim sectors, round robin over the banks from the one after the last served
  reg [BANK_W-1:0] vic_rr_q;
  reg vic_any;
  reg [BANK_W-1:0] vic_pick;
  reg vd_valid_q;
  reg [VIC_ID_W-1:0] vd_idx_q;
  reg [2-1:0] vd_sector_q;
  reg [SECTOR_W-1:0] vd_data_q;
  reg [4-1:0] vd_poison_q;

  always @(*) begin : vic_scan
    reg [BANK_W-1:0] bank;
    vic_any = 1'b0;
    vic_pick = vic_rr_q;
    bank = vic_rr_q + 1'b1;
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      if (!vic_any && vic_avail[bank]) begin
        vic_any  = 1'b1;
        vic_pick = bank;
      end
      bank = bank + 1'b1;
    end
  end

  assign vic_pop = vic_any ? ({{(NUM_BANKS - 1) {1'b0}}, 1'b1} << vic_pick) : {NUM_BANKS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_rr_q   <= {BANK_W{1'b0}};
      vd_valid_q <= 1'b0;
    end else begin
      vd_valid_q <= vic_any;
      if (vic_any) begin
        vic_rr_q <= vic_pick;
      end
    end
  end

  always @(posedge clk) begin
    if (vic_any) begin
      vd_idx_q <= vic_idx[VIC_ID_W*vic_pick+:VIC_ID_W];
      vd_sector_q <= vic_pick[BANK_W-1:1];
      vd_data_q <= vic_data[SECTOR_W*vic_pick+:SECTOR_W];
      vd_poison_q <= vic_poison[4*vic_pick+:4];
    end
  end

  assign vd_valid = vd_valid_q;
  assign vd_idx = vd_idx_q;
  assign vd_sector = vd_sector_q;
  assign vd_data = vd_data_q;
  assign vd_poison = vd_poison_q;

  // Error events: every bank's event is counted, and one per cycle is logged,
  // an uncorrectable one first, the lowest bank first within a kind
  reg ev_any;
  reg ev_pick_uncorr;
  reg [BANK_W-1:0] ev_pick;
  reg [BANK_W:0] ev_corr_sum;
  reg [BANK_W:0] ev_uncorr_sum;
  reg err_valid_q;
  reg err_uncorr_q;
  reg [ADDR_W-1:0] err_addr_q;
  reg [ERR_SYN_W-1:0] err_syn_q;
  reg [BANK_W:0] err_corr_cnt_q;
  reg [BANK_W:0] err_uncorr_cnt_q;

  always @(*) begin
    ev_any = 1'b0;
    ev_pick_uncorr = 1'b0;
    ev_pick = {BANK_W{1'b0}};
    ev_corr_sum = {(BANK_W + 1) {1'b0}};
    ev_uncorr_sum = {(BANK_W + 1) {1'b0}};
    for (b = NUM_BANKS - 1; b >= 0; b = b - 1) begin
      if (ev_valid[b] && (ev_uncorr[b] || !ev_pick_uncorr)) begin
        ev_any = 1'b1;
        ev_pick_uncorr = ev_uncorr[b];
        ev_pick = b[BANK_W-1:0];
      end
      ev_corr_sum   = ev_corr_sum + {{BANK_W{1'b0}}, ev_valid[b] & ~ev_uncorr[b]};
      ev_uncorr_sum = ev_uncorr_sum + {{BANK_W{1'b0}}, ev_valid[b] & ev_uncorr[b]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_corr_cnt_q <= {(BANK_W + 1) {1'b0}};
      err_uncorr_cnt_q <= {(BANK_W + 1) {1'b0}};
    end else begin
      err_valid_q <= ev_any;
      err_corr_cnt_q <= ev_corr_sum;
      err_uncorr_cnt_q <= ev_uncorr_sum;
    end
  end

  always @(posedge clk) begin
    if (ev_any) begin
      err_uncorr_q <= ev_uncorr[ev_pick];
      err_addr_q <= ev_addr[ADDR_W*ev_pick+:ADDR_W];
      err_syn_q <= ev_syn[ERR_SYN_W*ev_pick+:ERR_SYN_W];
    end
  end

  assign err_valid = err_valid_q;
  assign err_uncorr = err_uncorr_q;
  assign err_addr = err_addr_q;
  assign err_syn = err_syn_q;
  assign err_corr_cnt = err_corr_cnt_q;
  assign err_uncorr_cnt = err_uncorr_cnt_q;

endmodule
